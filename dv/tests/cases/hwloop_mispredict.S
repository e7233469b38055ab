/* Hardware loops with branches inside the body (DSP-extension chapter: a branch or jump
 * inside the body is predicted and resolved as anywhere else; a mispredict does not affect the
 * count). A data-dependent branch alternates direction in every iteration, in the line of
 * the last instruction and in an earlier line, so the front end mispredicts while loop ends
 * are in flight; a call from the body to a function outside it is transparent; a branch out
 * of the body leaves the loop active until software writes 0 to LPCOUNT0. */
#include "od_hwloop_asm.h"

TEST_BEGIN
  /* alternating branch in the first line of the body */
  li a0, 20
  li s2, 0
  li s3, 0
  li s4, 0
  lp_setup 0, 10, 1f
  andi t0, s2, 1
  beqz t0, 2f
  addi s3, s3, 1
2:
  addi s2, s2, 1
1:
  add s4, s4, s2
  check s2, 20, 1
  check s3, 10, 2
  check s4, 210, 3

  /* alternating branch right before the last instruction */
  .balign 8
  li a0, 17
  li s2, 0
  li s3, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  andi t0, s2, 2
  bnez t0, 1f
  addi s3, s3, 1
1:
  addi s5, s5, 1
  check s2, 17, 4
  check s3, 9, 5

  /* a call from the body */
  li a0, 6
  li s2, 0
  lp_setup 0, 10, 1f
  call leaf
1:
  addi s2, s2, 1
  check s2, 6, 6
  check s6, 6, 7

  /* nested, inner branch mispredicts, outer count 4 */
  li a0, 4
  li s2, 0
  li s3, 0
  lp_setup 1, 10, 1f
  li a1, 5
  lp_setup 0, 11, 2f
  addi s2, s2, 1
  andi t0, s2, 3
  bnez t0, 2f
  addi s3, s3, 1
2:
  nop
1:
  nop
  check s2, 20, 8
  check s3, 5, 9

  /* a branch out of the body: the loop stays active until LPCOUNT0 is written */
  li a0, 10
  li s2, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  li t0, 4
  beq s2, t0, 3f
1:
  nop
  fail 10
3:
  csrr t1, 0x806
  check t1, 7, 11
  csrw 0x806, zero
  csrr t1, 0x806
  check t1, 0, 12
  pass

leaf:
  addi s6, s6, 1
  ret
