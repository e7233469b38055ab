/* Forward progress of divides under a periodic interrupt (trap unit page, forward progress):
 * the interrupt agent pulses source 3 (edge, level 4) every 20 cycles, 120 times
 * (irq_periodic_cfg); the handler counts its entries and returns. Meanwhile the program runs
 * 24 DIV and REM instructions (34 cycles each in E1, longer than the period), each followed
 * by a check of its result: every one must complete although an entry cancels it whenever it
 * iterates at a request. The entry count must show that requests came during the divides:
 * the 24 divides take at least 24 x 34 cycles, over which the agent pulses at least 40 times;
 * an entry waits at most for one divide after a return (forward progress), so at least 12
 * entries are taken before the last divide retires. */
#include "od_irq_test.h"

  .option norvc

  .section .data
  .balign 4
  .globl irq_periodic_cfg
irq_periodic_cfg:
  .word 3                   /* source */
  .word 200                 /* first pulse, cycles after the start of the run */
  .word 20                  /* period */
  .word 120                 /* pulses */

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j bad
  j bad
  j bad
  j h3                      /* source 3 */
bad:
  fail 99

h3:
  addi s11, s11, 1
  mret

.macro div_check n
  li a1, 1000003 * (\n + 7)
  li a2, \n + 3
  div a3, a1, a2
  li t1, (1000003 * (\n + 7)) / (\n + 3)
  check_eq a3, t1, 10 + \n
  rem a4, a1, a2
  li t1, (1000003 * (\n + 7)) % (\n + 3)
  check_eq a4, t1, 40 + \n
.endm

TEST_BEGIN
  li s11, 0
  irq_edge 3, 4
  irq_on vtab
  /* wait for the first pulse */
  li t0, 2000
1:
  bnez s11, 2f
  addi t0, t0, -1
  bnez t0, 1b
  fail 1
2:
  .set .Ln, 0
  .rept 12
  div_check .Ln
  .set .Ln, .Ln + 1
  .endr
  li t1, 12
  blt s11, t1, 3f
  pass
3:
  fail 2
