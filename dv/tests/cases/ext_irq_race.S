/* Interrupt entry in the cycles around the grant of an external load that waits for an older
 * store's B response (programmer's model, "Memory attributes": a load from device memory is
 * performed exactly once and retires, an interrupt entry waits for it; a load from memory may
 * be abandoned by an entry and is performed again after the return; timing chapter, "Accesses
 * outside the DTCMs", rows "load after a store outside the DTCMs" and "interrupt entry or debug
 * halt with an external access in E2 or W": an abandoned load's data is dropped when it comes).
 * Edge source 3 at priority 5, vectored entry (its table word jumps to race_handler), MIE set.
 * Each case, with x21 the window's base, x22 = x21 + 8n, x20 = IPSET, x19 = 1 << 3:
 *   sw x1, ST_OFF(x22)    a store whose B the AXI agent answers D cycles after its W beat
 *   sw x19, 0(x20)        IPSET of source 3: the request reaches the trap unit a few cycles on
 *   N NOPs
 *   lw x3, LD_OFF(x22)    waits until the store's B (ordering rule), then issues
 *   add x4, x3, x3
 * swept over D = 1 .. 20 (simulation register axi_slave_ctl word 1, set before each case) and
 * N = 0 .. 3 (one copy of the loop per N), so the entry falls before, in and after the cycle
 * the load is granted. The handler's first instruction is lw x5, H_OFF(x21), its own word.
 * Device case (x21 = EXT_DEV, the testbench's AXI device window; stores to 0x400 + 8n, loads
 * from 8n): every device word is read exactly once (+axi_counts: the table below, and no
 * other read or write of the device window), x3 is the word's value, x4 = 2 * x3, one entry
 * per case, and the handler's load returns its own word. Memory case (x21 = race_mem in the
 * AXI memory; the store writes the other word of the load's 8-byte granule; reads answered 30
 * cycles after AR, axi_slave_ctl word 0): the same data checks; the load may be read twice.
 * The reference model checks every retired value, the handler's loads included. A failed
 * check ends with code (case << 12) | (N << 8) | (D << 3) | check, case 1 device, 2 memory;
 * check 1 x3, 2 x4, 3 the entry count, 4 the handler's data; code 1 is the total entry count
 * at the end, code 3 an exception. */
#include "od_irq_test.h"
#include "od_ext.h"

#define NCASE   80          /* 4 NOP counts x 20 B delays */
#define NDELAY  20
#define ST_OFF  0x400       /* device case: the store's offset from the load's word */
#define H_OFF   0x3F0       /* the handler's word */
#define VBASE   0x3C000000  /* the word of case n: VBASE + n * VSTEP */
#define VSTEP   0x00010101
#define HDEV    0x6D5E4F30  /* the handler's device word */
#define HMEM    0x2E468926  /* the handler's memory word */
#define MEM_LAT 30
#define SRC     3

  ext_ctl_data

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 2 * NCASE + 1
  .set .Lk, 0
  .rept NCASE
  .word EXT_DEV + 8 * .Lk, 1, 1
  .word EXT_DEV + ST_OFF + 8 * .Lk, 0, 1
  .set .Lk, .Lk + 1
  .endr
  .word EXT_DEV + H_OFF, NCASE, 1
race_rec:
  .word 0, 0                /* the handler's data, entries */

  /* memory case: word n of its granule VBASE + n * VSTEP, the store's word beside it */
  .section .axidata, "aw"
  .balign 8
race_mem:
  .set .Lk, 0
  .rept NCASE
  .word VBASE + .Lk * VSTEP, 0
  .set .Lk, .Lk + 1
  .endr
  .space H_OFF - 8 * NCASE
  .word HMEM, 0

  .text
  .option push
  .option norvc
  .balign 512
race_vectors:
  .rept OD_IRQ_CAUSE_BASE + SRC
  j race_exc
  .endr
  j race_handler

race_exc:
  li a0, 3
  j od_exit

/* uses x5, x6, x7 only (the cases keep nothing there) */
race_handler:
  lw x5, H_OFF(x21)
  la x6, race_rec
  sw x5, 0(x6)
  lw x7, 4(x6)
  addi x7, x7, 1
  sw x7, 4(x6)
  mret

/* a1 = check; s7 = D, s11 = (case << 4) | N */
race_fail:
  slli a0, s11, 8
  slli t3, s7, 3
  or a0, a0, t3
  or a0, a0, a1
  j od_exit

.macro settle
  li s8, 150
.Ls\@:
  addi s8, s8, -1
  bnez s8, .Ls\@
.endm

.macro race_chk a, b, no
  beq \a, \b, .Lok\@
  li a1, \no
  j race_fail
.Lok\@:
.endm

/* The sweep of D for N = nops, cases n0 .. n0 + NDELAY - 1 from x21; st_off is the store's
 * offset from x22 (the load's word is at 0(x22)); hval the handler's word. s9 holds the value
 * of case n, s10 the entries so far. */
.macro race_sweep kind, nops, n0, st_off, hval
  li s11, ((\kind) << 4) | (\nops)
  addi x22, x21, 8 * (\n0)
  li s9, VBASE + (\n0) * VSTEP
  li s7, 1
.Lcase\@:
  la t5, axi_slave_ctl
  sw s7, 4(t5)
  settle
  li x3, 0
  li x4, 0
  not x1, s9
  .balign 8
  sw x1, \st_off(x22)
  sw x19, 0(x20)
  .rept \nops
  nop
  .endr
  lw x3, 0(x22)
  add x4, x3, x3
  settle
  race_chk x3, s9, 1
  add t3, s9, s9
  race_chk x4, t3, 2
  addi s10, s10, 1
  la t3, race_rec
  lw t4, 4(t3)
  race_chk t4, s10, 3
  lw t4, 0(t3)
  li t3, \hval
  race_chk t4, t3, 4
  addi x22, x22, 8
  li t3, VSTEP
  add s9, s9, t3
  addi s7, s7, 1
  li t3, NDELAY + 1
  bne s7, t3, .Lcase\@
.endm

TEST_BEGIN
  li x20, OD_IRQ_BASE + OD_IRQ_IPSET(0)
  li x19, 1 << SRC
  li s10, 0
  /* the device words: case n's at 8n, the handler's at H_OFF */
  li x21, EXT_DEV
  mv x22, x21
  li s9, VBASE
  li t3, NCASE
  li t4, VSTEP
1:
  sw s9, 0(x22)
  add s9, s9, t4
  addi x22, x22, 8
  addi t3, t3, -1
  bnez t3, 1b
  li t3, HDEV
  sw t3, H_OFF(x21)
  irq_edge SRC, 5
  irq_on race_vectors

  race_sweep 1, 0, 0, ST_OFF, HDEV
  race_sweep 1, 1, NDELAY, ST_OFF, HDEV
  race_sweep 1, 2, 2 * NDELAY, ST_OFF, HDEV
  race_sweep 1, 3, 3 * NDELAY, ST_OFF, HDEV

  ext_rd_latency MEM_LAT
  la x21, race_mem
  race_sweep 2, 0, 0, 4, HMEM
  race_sweep 2, 1, NDELAY, 4, HMEM
  race_sweep 2, 2, 2 * NDELAY, 4, HMEM
  race_sweep 2, 3, 3 * NDELAY, 4, HMEM
  ext_rd_latency 0
  ext_b_latency 0
  la t3, race_rec
  lw t4, 4(t3)
  check t4, 2 * NCASE, 1
  .option pop
  pass
