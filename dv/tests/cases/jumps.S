/* JAL and JALR: link values (pc + 4), forward and backward targets, JALR with a negative
 * offset, JALR clearing bit 0 of the target, and rd = rs1. */
#include "od_test.h"

TEST_BEGIN
  .option push
  .option norvc
  jal a1, 1f
l_jal:
  fail 1
1:
  la a2, l_jal
  check_eq a1, a2, 2
  /* backward JAL */
  j 3f
2:
  jal a3, 4f
3:
  jal zero, 2b
4:
  la a2, 3b
  check_eq a3, a2, 3
  /* JALR with an offset and the link */
  la a4, 5f + 8
  jalr a5, -8(a4)
l_jalr:
  fail 4
5:
  la a2, l_jalr
  check_eq a5, a2, 5
  /* target bit 0 is cleared */
  la a4, 6f
  addi a4, a4, 1
  jalr zero, 0(a4)
  fail 6
6:
  /* rd = rs1: the target uses the old value */
  la a6, 7f
  jalr a6, 0(a6)
l_same:
  fail 7
7:
  la a2, l_same
  check_eq a6, a2, 8
  /* call and return */
  call leaf
  check a0, 42, 9
  .option pop
  pass

leaf:
  li a0, 42
  ret
