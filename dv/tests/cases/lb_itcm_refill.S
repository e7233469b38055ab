/* Loop buffer: a loop costs the same number of cycles whether its lines hit or miss
 * (loop-buffer page: the buffer changes ITCM activity only, never cycle counts), over three
 * runs of one hardware loop whose body spans three fetch lines: the first with its first
 * iteration read from the ITCM, the second entirely from the buffer, the third after a
 * hardware loop over 40 lines (more than the buffer holds: every set takes more lines than
 * it has ways, so every unlocked line is replaced) has refilled the buffer, so its first
 * iteration is read from the ITCM again. The three counts are equal (codes 1, 2); the sums
 * are checked (codes 3, 4, 5). */
#include "lb_thrash.h"

#define COUNT 50

TEST_BEGIN
  .option push
  .option norvc
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  call body_fn
  mv s6, a0                  /* first run: first iteration from the ITCM */
  call body_fn
  mv s7, a0                  /* second run: every line from the buffer */
  check_eq s6, s7, 1
  call thrash
  check t2, 240, 3
  call body_fn
  mv s8, a0                  /* third run: first iteration from the ITCM again */
  check_eq s6, s8, 2
  li t2, 3 * COUNT
  check_eq s2, t2, 4
  check_eq s5, t2, 5
  .option pop
  pass

  .option push
  .option norvc
  .balign 8
body_fn:
  li a0, COUNT
  csrr t0, mcycle
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  addi s3, s3, 2
  add s4, s4, s2
  xor s4, s4, s3
  slli t3, s2, 2
1:
  addi s5, s5, 1
  .balign 8
  csrr t1, mcycle
  sub a0, t1, t0
  ret

  .option pop
  lb_thrash_fn
