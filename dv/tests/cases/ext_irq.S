/* Interrupt entry with an issued external load (timing chapter, "Accesses outside the DTCMs",
 * row "interrupt entry or debug halt with an external access in E2 or W"; programmer's model,
 * "Memory attributes"). An issued load from device memory is performed once and waited for:
 * the entry is taken in the cycle it retires, so it moves with the slave latency. An issued
 * load from memory is abandoned: the entry does not wait for it, and the load runs again after
 * the return. Each case sets edge source 0 pending through IPSET and issues the load right
 * behind the store (its request leaves before the controller presents the request: the
 * pending bit is set in the store's W cycle + 2 and resolved over 3 more cycles), with the
 * AXI memory agent's read latency L = L1 and then L = L2 (simulation register axi_slave_ctl
 * word 0). The handler (direct mode, so no jump of a vector table lies before it) reads
 * mcycle as its first instruction; from an mcycle read before the IPSET:
 *   device load: entry(L2) - entry(L1) = L2 - L1, mepc the instruction after the load (it
 *     retired), each device word read exactly once (+axi_counts);
 *   memory load: entry(L2) - entry(L1) = 0, mepc the load, each memory word read twice (the
 *     abandoned read and the one after the return).
 * A device case and a memory case run first, untimed. The handler records mcycle, mepc and
 * mcause and counts the entries. The reference model checks the entries (its entry bound
 * included) and the loaded values. */
#include "od_irq_test.h"
#include "od_ext.h"

#define L1 20
#define L2 50

  ext_ctl_data

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 7
  .word EXT_DEV + 0x98, 1, 1
  .word mem_w2, 2, 0
  .word EXT_DEV + 0x80, 1, 1
  .word EXT_DEV + 0x90, 1, 1
  .word EXT_DEV + 0x88, 1, 1
  .word mem_w0, 2, 0
  .word mem_w1, 2, 0
entry_cycle:
  .word 0                   /* mcycle at entry, mepc, mcause, entries */
  .word 0, 0, 0

  .section .axidata, "aw"
  .balign 8
mem_w0:
  .word 0x01230123, 0
mem_w1:
  .word 0x04560456, 0
mem_w2:
  .word 0x07890789, 0

  .text
  .balign 4
/* every trap and interrupt (mtvec direct mode); uses t0 and t1, which the program keeps
 * nothing in across an interrupt */
irq_handler:
  csrr t0, mcycle
  la t1, entry_cycle
  sw t0, 0(t1)
  csrr t0, mepc
  sw t0, 4(t1)
  csrr t0, mcause
  sw t0, 8(t1)
  lw t0, 12(t1)
  addi t0, t0, 1
  sw t0, 12(t1)
  mret

.macro settle
  li t2, 80
.Ls\@:
  addi t2, t2, -1
  bnez t2, .Ls\@
.endm

/* IPSET of source 0, then the load at lbl from off(base) at read latency lat; dst = the
 * entry's mcycle minus the one before the IPSET; checks the value (val) and mepc = lbl + 4 *
 * after (code, code + 1) */
.macro irq_case dst, lat, lbl, off, base, val, after, code
  ext_rd_latency \lat
  settle
  li a1, 0
  .balign 8
  csrr s6, mcycle
  irq_set 0
\lbl:
  lw a1, \off(\base)
  add s7, s7, a1
  settle
  la t2, entry_cycle
  lw \dst, 0(t2)
  sub \dst, \dst, s6
  li t3, \val
  check_eq a1, t3, \code
  lw t3, 4(t2)
  la t4, \lbl + 4 * \after
  check_eq t3, t4, \code + 1
  lw t3, 8(t2)
  check t3, OD_IRQ_MCAUSE(0), \code + 2
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, EXT_DEV
  la s3, mem_w0
  li t0, 0x0a0a0a0a
  sw t0, 0x80(s2)
  li t0, 0x0b0b0b0b
  sw t0, 0x88(s2)
  sw t0, 0x98(s2)
  sw t0, 0x90(s2)
  lw t0, 0x90(s2)           /* after the four B responses */
  /* edge source 0 at priority 2, presentation on, direct-mode mtvec, MEIE and MIE */
  irq_wr OD_IRQ_SRC_CFG(0), 2
  irq_wr OD_IRQ_TRIG(0), 1
  irq_wr OD_IRQ_IE(0), 1
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  la t5, irq_handler
  csrw mtvec, t5
  li t5, OD_MIE_MEIE
  csrs mie, t5
  csrsi mstatus, OD_MSTATUS_MIE

  /* the first entry runs the handler's code with the branch predictors cold: not timed */
  irq_case s4, L1, ld_dev0, 0x98, s2, 0x0b0b0b0b, 1, 80
  irq_case s4, L1, ld_mem0, 16, s3, 0x07890789, 0, 85
  irq_case s4, L1, ld_dev1, 0x80, s2, 0x0a0a0a0a, 1, 10
  irq_case s5, L2, ld_dev2, 0x88, s2, 0x0b0b0b0b, 1, 20
  sub t2, s5, s4
  check t2, L2 - L1, 30

  irq_case s4, L1, ld_mem1, 0, s3, 0x01230123, 0, 40
  irq_case s5, L2, ld_mem2, 8, s3, 0x04560456, 0, 50
  sub t2, s5, s4
  check t2, 0, 60
  la t2, entry_cycle
  lw t3, 12(t2)
  check t3, 6, 70
  ext_rd_latency 0
  .option pop
  pass
