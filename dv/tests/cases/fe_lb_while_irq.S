/* A while-loop locked in the loop buffer keeps its lines across interrupts whose handlers run
 * other loops (loop-buffer unit page: a locked line that has issued is never replaced; the
 * DSP-extension chapter, loop-buffer lock and unlock). LB.LOCK is taken right before a branch
 * loop of 700 iterations; the interrupt agent (irq_periodic_cfg) pulses edge source 0 five
 * times while it runs, 311 cycles apart (not a multiple of the loop's period, so the entries
 * fall at different points of the loop; the first one after the program's set-up, since
 * pulses that arrive before the loop are tail-chained at irq_on and the loop would then run
 * without any). Each handler runs a hardware loop over a body of 40 fetch lines (more than
 * the buffer holds, so its fills replace every unlocked line) and a branch loop of its own,
 * and counts the entries whose mepc lies in the while-loop. The testbench counts the ITCM reads of the
 * while-loop's lines (between lb_window_start and lb_window_end) after its first taken back
 * branch and fails the test unless there are none: every refetch after a return hits the
 * locked lines. The program requires an entry inside the loop and checks the loop's sums. */
#include "od_irq_test.h"
#include "od_hwloop_asm.h"

#define ITERS 700
#define X_T1 6

  .data
  .balign 4
  .globl irq_periodic_cfg
irq_periodic_cfg:
  .word 0           /* edge source 0 */
  .word 700         /* first pulse (cycle) */
  .word 311         /* period */
  .word 5           /* pulses: ten log records of the sixteen */

  irq_log_data 16

  .pushsection .bss
  .balign 4
in_loop:
  .space 4
handler_sum:
  .space 4
  .popsection

  .text
  irq_vectors vtab, 2

irq_exception:
  fail 99

  .option push
  .option norvc
irq_action:
  /* an entry inside the while-loop */
  csrr t2, mepc
  la t3, lb_window_start
  la t4, lb_window_end
  bltu t2, t3, 1f
  bgeu t2, t4, 1f
  la t3, in_loop
  lw t4, 0(t3)
  addi t4, t4, 1
  sw t4, 0(t3)
1:
  /* a hardware loop over 40 lines (more than the buffer holds, so every set takes more of
   * them than it has free ways and replaces its unlocked lines), then a branch loop */
  li t1, 3
  li t2, 0
  .balign 8
  nop
  lp_setup 0, X_T1, 2f
  .rept 79
  addi t2, t2, 1
  .endr
2:
  addi t2, t2, 1
  li t1, 30
3:
  addi t2, t2, 1
  addi t1, t1, -1
  bnez t1, 3b
  la t3, handler_sum
  lw t4, 0(t3)
  add t4, t4, t2
  sw t4, 0(t3)
  ret

  .balign 8
while_fn:
  lb_lock
  .balign 8
lb_window_start:
  addi s2, s2, 1
  add s3, s3, s2
  addi a0, a0, -1
  bnez a0, lb_window_start
  .balign 8
lb_window_end:
  lb_unlock
  ret
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  irq_edge 0, 3
  irq_edge 1, 5
  irq_log_reset
  irq_on vtab
  li s2, 0
  li s3, 0
  li a0, ITERS
  call while_fn
  check s2, ITERS, 1
  li t2, ITERS * (ITERS + 1) / 2
  check_eq s3, t2, 2
  la t3, in_loop
  lw t4, 0(t3)
  bnez t4, 4f
  fail 3
4:
  /* every handler added 3 * 80 + 30 */
  la t3, handler_sum
  lw t4, 0(t3)
  li t5, 3 * 80 + 30
  remu a1, t4, t5
  check a1, 0, 4
  .option pop
  pass
