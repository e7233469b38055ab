/* The loop-buffer lock under pressure (loop-buffer page: a line executed while lock-on-fill
 * is on is locked and never replaced; requirement: a locked while-loop reads the ITCM only
 * in its first iteration). The while-loop is two lines of one buffer set (64 bytes apart,
 * the same set in both configurations): line A, whose first instruction waits for a DIV
 * issued after LB.LOCK, and a trained JAL to line B, which counts and branches back. While A
 * waits in D, fetch runs ahead and fills A, then B, then again A and B, into a set whose
 * every way holds an executed, unlocked line of a 40-line hardware loop run just before
 * (so no way is free): a fill may take only those ways, never a loop line that is filled but
 * not yet marked executed (still in the fetch queue or in F2). Edge source 0 is pulsed every
 * 601 cycles during the loop (irq_periodic_cfg); each handler runs the 40-line hardware loop
 * again, which replaces every unlocked line. tests.list runs it also under FIXED AXI slave
 * bursts into the ITCM's free half aimed at either bank. The testbench
 * (od_lb_line_monitor, table lb_lines) counts the ITCM reads of A and B on both core read
 * ports per iteration and fails the test on any read after the first iteration or with
 * fewer than ITERS iterations. The program checks the loop's sum, that entries were taken
 * inside the loop, and the handlers' sums. The pulses are counted from the start of the
 * simulation and cover some 36,000 cycles, so that they fall inside the loop also when the
 * AXI traffic's set-up delays the program's start. */
#include "od_irq_test.h"
#include "lb_thrash.h"

#define ITERS 8000
#define X_T1 6

  .data
  .balign 4
  .globl irq_periodic_cfg
irq_periodic_cfg:
  .word 0           /* edge source 0 */
  .word 1500        /* first pulse (cycle) */
  .word 601         /* period */
  .word 60          /* pulses */
  .globl lb_lines
lb_lines:
  .word 2
  .word ITERS
  .word lock_run
  .word lbp_a, lbp_b

  .text
  .option push
  .option norvc
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j handler
bad:
  fail 99

/* Source 0: counts its entries in s8 and those whose mepc lies in the while-loop in s7, runs
 * the 40-line hardware loop and adds its sum to s9. Uses t0..t3, t5, t6 only (the shadow
 * stack keeps the loop registers; the program keeps those registers free). */
handler:
  addi s8, s8, 1
  csrr t5, mepc
  la t6, lbp_a
  sub t5, t5, t6
  srli t5, t5, 3
  beqz t5, 1f
  addi t5, t5, -8          /* lbp_b is 64 bytes (8 lines) after lbp_a */
  bnez t5, 2f
1:
  addi s7, s7, 1
2:
  mv t3, ra
  call thrash
  mv ra, t3
  add s9, s9, t2
  mret

  .option pop
  lb_thrash_fn
  .option push
  .option norvc

/* the while-loop: a0 iterations; s3 += t4 in each; one line each */
  .balign 64
lbp_a:
  add s3, s3, t4
  j lbp_b
  .balign 64
lbp_b:
  addi a0, a0, -1
  bnez a0, lbp_a
  ret

lock_run:
  lb_lock
  div t4, a5, a6
  j lbp_a
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  irq_edge 0, 3
  li s7, 0
  li s8, 0
  li s9, 0
  li s3, 0
  li a5, 7000
  li a6, 7
  /* train the BTB and the bimodal counters on the loop, unlocked (no line filled) */
  li t4, 1
  li a0, 4
  call lbp_a
  check s3, 4, 1
  li s3, 0
  /* every set full of executed, unlocked lines */
  call thrash
  call thrash
  irq_on vtab
  li a0, ITERS
  call lock_run
  lb_unlock
  csrci mstatus, OD_MSTATUS_MIE
  li t2, ITERS * 1000
  check_eq s3, t2, 2
  bnez s7, 4f
  fail 3
4:
  li t5, 240
  mul t5, t5, s8
  check_eq s9, t5, 4
  .option pop
  pass
