/* Store errors under a full write queue (timing chapter, "Accesses outside the DTCMs": a
 * store's error response raises the imprecise bus-error interrupt, source 64, one per failing
 * store; interrupt controller and trap unit chapter, bus-error source). The AXI memory agent
 * holds AW ready low for HOLD cycles (simulation register axi_slave_ctl word 2) while the
 * program stores NST words to addresses the agent answers SLVERR, more than the write queue
 * holds, so the queue fills and E1 stalls; then the responses come in order. Checks: every
 * failing store has its bus-error pulse with its own address (the reference model matches
 * each pulse with a store it saw fail; +expect_berr_each: none is missing at the end); the
 * handler is entered and its first record holds mcause 96 and IC_BERR_ADDR = the first
 * failing store's address; the handler clears the flag on each entry, and its last entry
 * comes after the last error, so IC_BERR reads 0 at the end; a good device store between the
 * failing ones completes (read back). */
#include "od_irq_test.h"
#include "od_ext.h"

#define NST 8
#define HOLD 200
#define WAIT_LOOPS 400

  ext_ctl_data

  .section .bss
  .balign 4
rec_count:
  .space 4
rec:
  .space 8 * 16             /* per entry: mcause, IC_BERR_ADDR */

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  .rept 64
  j bad
  .endr
  j h_berr                  /* source 64 */
bad:
  fail 99

h_berr:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  la t0, rec_count
  lw t1, 0(t0)
  addi t2, t1, 1
  sw t2, 0(t0)
  li t2, 15
  bgeu t1, t2, 1f           /* keep the first 15 records */
  slli t2, t1, 3
  la t3, rec
  add t2, t2, t3
  csrr t3, mcause
  sw t3, 0(t2)
  li t0, OD_IRQ_BASE
  lw t3, OD_IRQ_BERR_ADDR(t0)
  sw t3, 4(t2)
1:
  li t0, OD_IRQ_BASE
  li t3, 1
  sw t3, OD_IRQ_BERR(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 16
  mret

TEST_BEGIN
  .option push
  .option norvc
  irq_wr OD_IRQ_SRC_CFG(OD_IRQ_SRC_BUS_ERROR), 4
  irq_wr OD_IRQ_BERR_CTRL, 1
  irq_on vtab
  li s1, EXT_ERR
  li s2, EXT_DEV
  li a2, 0x0e0e0e0e
  ext_aw_hold HOLD, 1
  .set .Li, 0
  .rept NST / 2
  sw a2, 8 * .Li(s1)
  .set .Li, .Li + 1
  .endr
  sw a2, 0x40(s2)
  .rept NST / 2
  sw a2, 8 * .Li(s1)
  .set .Li, .Li + 1
  .endr
  /* the good store's B comes before the later errors' (in order); its read waits for it */
  lw t2, 0x40(s2)
  check_eq t2, a2, 1
  /* wait for the handler to have seen the last error: IC_BERR clear, no entry for a while */
  li s3, WAIT_LOOPS
2:
  addi s3, s3, -1
  bnez s3, 2b
  la t0, rec_count
  lw t1, 0(t0)
  bnez t1, 3f
  fail 2
3:
  la s4, rec
  lw t1, 0(s4)
  check t1, OD_IRQ_MCAUSE(OD_IRQ_SRC_BUS_ERROR), 3
  lw t1, 4(s4)
  check_eq t1, s1, 4
  irq_rd t1, OD_IRQ_BERR
  check t1, 0, 5
  .option pop
  pass
