/* Exceptions inside an exception handler inside an interrupt handler (trap unit page,
 * exceptions inside a handler; SHSTAT's XNEST and HEXC). The handler of edge source 0 takes
 * an ECALL; the exception handler, entered at depth d = 0 (SAVED = 1, HEXC = 1, XNEST = 0),
 * saves mepc and mstatus on a software stack, as the page asks of an exception handler that
 * may itself trap, and takes another ECALL, down to depth D. At every depth it checks
 * XNEST = d and HEXC = 1 on entry, and after the nested handler's MRET it checks XNEST = d
 * again and its own mepc (its ECALL) and mcause (11) restored from its stack before its own
 * MRET (codes 10 + d: XNEST on entry, 40 + d: after the return). The interrupt handler then
 * checks that its mepc, mcause and MPIE/MPP are those of its entry, XNEST = 0 and HEXC = 0
 * (code 2), and its MRET pops the frame: the thread code resumes at the next instruction with
 * SHSTAT.DEPTH = 0 (codes 3, 4). Phase 1 nests D = 15 (XNEST 0 to 14), phase 2 D = 17: XNEST
 * reaches 15 and stays there (codes 70 + d, d = 15, 16), the specification's limit; the
 * returns from that depth are not defined there, so phase 2 ends the test from the deepest
 * handler. The exception handler counts its entries (code 5). */
#include "od_irq_test.h"

#define MSTATUS_TRAP_BITS 0x1888
#define XNEST_SHIFT 12
#define SHSTAT_HEXC 0x400

  .section .bss
  .balign 8
exc_stack:
  .space 8 * 20
  .text
  .option push
  .option norvc
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, exc_entry
  j irq_handler

/* Exception handler: s2 = depth, s3 = target depth, s4 = entries, s5 = stack pointer. */
exc_entry:
  addi s4, s4, 1
  csrr t0, OD_CSR_SHSTAT
  srli t1, t0, XNEST_SHIFT
  andi t1, t1, 15
  li t2, 15
  mv t3, s2
  bltu t3, t2, 1f
  mv t3, t2                  /* saturated at 15 */
1:
  beq t1, t3, 2f
  li a0, 10
  add a0, a0, s2
  blt s2, t2, 3f
  addi a0, a0, 60
3:
  j od_exit
2:
  andi t0, t0, SHSTAT_HEXC
  bnez t0, 4f
  fail 6
4:
  csrr t0, mcause
  li t1, 11
  beq t0, t1, 5f
  fail 7
5:
  addi s2, s2, 1
  bltu s2, s3, 6f
  /* the deepest level */
  li t2, 15
  bgtu s3, t2, 9f            /* phase 2: saturated; the returns are not defined: end here */
  j 8f
6:
  /* save mepc and the trap bits of mstatus, then trap again */
  csrr t0, mepc
  sw t0, 0(s5)
  csrr t0, mstatus
  sw t0, 4(s5)
  addi s5, s5, 8
  ecall
  addi s5, s5, -8
  lw t0, 0(s5)
  csrw mepc, t0
  lw t0, 4(s5)
  li t1, MSTATUS_TRAP_BITS
  and t0, t0, t1
  csrc mstatus, t1
  csrs mstatus, t0
8:
  addi s2, s2, -1
  /* XNEST = this level's depth after the nested return */
  csrr t0, OD_CSR_SHSTAT
  srli t1, t0, XNEST_SHIFT
  andi t1, t1, 15
  beq t1, s2, 7f
  li a0, 40
  add a0, a0, s2
  j od_exit
7:
  csrr t0, mcause
  li t1, 11
  beq t0, t1, 10f
  fail 8
10:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
9:
  check s4, 17, 9
  pass

/* Interrupt handler of source 0: one nest of s3 exceptions. */
irq_handler:
  csrr s6, mepc
  csrr s7, mstatus
  li t0, MSTATUS_TRAP_BITS
  and s7, s7, t0
  li s2, 0
  ecall
  csrr t0, mepc
  bne t0, s6, 11f
  csrr t0, mcause
  li t1, OD_IRQ_MCAUSE(0)
  bne t0, t1, 11f
  csrr t0, mstatus
  li t1, MSTATUS_TRAP_BITS
  and t0, t0, t1
  bne t0, s7, 11f
  csrr t0, OD_CSR_SHSTAT
  li t1, (15 << XNEST_SHIFT) | SHSTAT_HEXC
  and t0, t0, t1
  bnez t0, 11f
  addi s8, s8, 1
  mret
11:
  fail 2
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  irq_edge 0, 4
  irq_on vtab
  la s5, exc_stack
  li s4, 0
  li s8, 0
  /* phase 1: 15 nested exceptions */
  li s3, 15
  irq_set 0
  li t0, 200
12:
  bnez s8, 13f
  addi t0, t0, -1
  bnez t0, 12b
13:
  check s8, 1, 3
  csrr t0, OD_CSR_SHSTAT
  andi t0, t0, OD_SHSTAT_DEPTH_MASK
  check t0, 0, 4
  check s4, 15, 5
  /* phase 2: 17, XNEST saturates; the test ends in the deepest handler */
  li s4, 0
  li s3, 17
  irq_set 0
  li t0, 200
14:
  addi t0, t0, -1
  bnez t0, 14b
  fail 1
  .option pop
