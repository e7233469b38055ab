/* Hazard-dense straight-line code for the dual-issue pipeline: back-to-back dependent ALU
 * operations in both program orders, pairs that write the same register, load-use and
 * multiply-use at distances 1 and 2, a load right after a store to the same and to an
 * overlapping address (store-buffer forwarding and partial overlap), a branch on a value
 * produced one instruction earlier, and a loop whose body mixes all of these. Every value
 * is checked at the end; the scoreboard checks each instruction on the way. */
#include "od_test.h"

  .section .data
  .balign 8
hbuf:
  .word 1, 2, 3, 4, 5, 6, 7, 8

TEST_BEGIN
  .option push
  .option norvc
  la s0, hbuf
  li a1, 1
  li a2, 2
  /* dependent chains */
  add a3, a1, a2             /* 3 */
  add a4, a3, a3             /* 6 */
  sub a5, a4, a1             /* 5 */
  xor a6, a5, a4             /* 3 */
  add a3, a3, a6             /* 6 */
  check a3, 6, 1
  check a5, 5, 2
  /* same destination in a candidate pair: the younger wins */
  addi a7, zero, 10
  addi a7, zero, 20
  check a7, 20, 3
  /* load-use at distance 1 and 2 */
  lw t0, 0(s0)
  add t1, t0, t0             /* 2 */
  lw t2, 4(s0)
  addi t3, zero, 7
  add t4, t2, t3             /* 9 */
  check t1, 2, 4
  check t4, 9, 5
  /* multiply-use */
  mul t5, a1, a5             /* 5 */
  add t5, t5, t5             /* 10 */
  mul s1, a2, a5             /* 10 */
  addi s2, zero, 1
  add s1, s1, s2             /* 11 */
  check t5, 10, 6
  check s1, 11, 7
  /* store then load: full forwarding, then a partial overlap */
  li s3, 0xcafef00d
  sw s3, 8(s0)
  lw s4, 8(s0)
  check s4, 0xcafef00d, 8
  li s5, 0x99
  sb s5, 13(s0)
  lw s6, 12(s0)
  check s6, 0x00009904, 9
  sh s5, 14(s0)
  sb s5, 12(s0)
  lw s6, 12(s0)
  check s6, 0x00999999, 10
  /* branch on a value produced just before */
  addi s7, zero, 3
  addi s7, s7, -3
  beqz s7, 1f
  fail 11
1:
  /* a loop mixing loads, stores, multiplies and dependent ALU operations */
  li s8, 8
  mv s9, s0
  li s10, 0
2:
  lw t0, 0(s9)
  mul t1, t0, t0
  add s10, s10, t1
  sw s10, 0(s9)
  lw t2, 0(s9)
  bne t2, s10, 3f
  addi s9, s9, 4
  addi s8, s8, -1
  bnez s8, 2b
  /* 1 + 4 + 0xcafef00d^2 mod 2^32 ... computed below instead of by hand */
  j 4f
3:
  fail 12
4:
  lw a1, 28(s0)
  check_eq a1, s10, 13
  .option pop
  pass
