/* Conditional branches: BEQ, BNE, BLT, BGE, BLTU, BGEU, each taken and not taken, forward
 * and backward, on signed and unsigned corner values. A wrong direction ends in a failed
 * check. */
#include "od_test.h"

/* Fails with code unless the branch "op a, b" is taken. */
.macro br_taken op, a, b, code
  \op \a, \b, .Ltaken\@
  fail \code
.Ltaken\@:
.endm

/* Fails with code if the branch "op a, b" is taken. */
.macro br_not_taken op, a, b, code
  \op \a, \b, .Lwrong\@
  j .Lok\@
.Lwrong\@:
  fail \code
.Lok\@:
.endm

TEST_BEGIN
  li s0, -1
  li s1, 1
  li s2, 0x80000000
  li s3, 0x7fffffff
  br_taken beq, s1, s1, 1
  br_not_taken beq, s0, s1, 2
  br_taken bne, s0, s1, 3
  br_not_taken bne, s2, s2, 4
  br_taken blt, s0, s1, 5
  br_not_taken blt, s1, s0, 6
  br_taken blt, s2, s3, 7
  br_not_taken blt, s1, s1, 8
  br_taken bge, s1, s0, 9
  br_taken bge, s1, s1, 10
  br_not_taken bge, s2, s3, 11
  br_taken bltu, s1, s0, 12
  br_not_taken bltu, s0, s1, 13
  br_not_taken bltu, s3, s3, 14
  br_taken bltu, s3, s2, 15
  br_taken bgeu, s0, s1, 16
  br_taken bgeu, s2, s2, 17
  br_not_taken bgeu, s1, s0, 18
  br_taken beq, zero, zero, 19
  /* backward branches: a counted loop of each condition */
  li a1, 5
  li a2, 0
1:
  addi a2, a2, 1
  addi a1, a1, -1
  bnez a1, 1b
  check a2, 5, 20
  li a1, -3
2:
  addi a1, a1, 1
  blt a1, zero, 2b
  check a1, 0, 21
  li a1, 0
  li a3, 4
3:
  addi a1, a1, 1
  bltu a1, a3, 3b
  check a1, 4, 22
  li a1, 10
4:
  addi a1, a1, -3
  bge a1, zero, 4b
  check a1, -2, 23
  li a1, 3
5:
  addi a1, a1, -1
  bgeu a1, s1, 5b
  check a1, 0, 24
  li a1, 0
6:
  addi a1, a1, 1
  beq a1, s1, 6b
  check a1, 2, 25
  pass
