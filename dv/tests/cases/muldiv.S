/* M extension: MUL, MULH, MULHSU, MULHU on sign corner values, and DIV, DIVU, REM, REMU
 * including division by zero (quotient all ones, remainder the dividend) and the signed
 * overflow -2^31 / -1 (quotient -2^31, remainder 0), as the RISC-V specification defines. */
#include "od_test.h"

TEST_BEGIN
  li s0, 0x80000000
  li s1, -1
  li s2, 0x7fffffff
  li s3, 3
  li s4, -7
  mul a1, s2, s2
  check a1, 0x00000001, 1
  mulh a1, s2, s2
  check a1, 0x3fffffff, 2
  mulhu a1, s1, s1
  check a1, 0xfffffffe, 3
  mulh a1, s1, s1
  check a1, 0, 4
  mulhsu a1, s1, s1
  check a1, 0xffffffff, 5
  mulh a1, s0, s0
  check a1, 0x40000000, 6
  mulhsu a1, s0, s1
  check a1, 0x80000000, 7
  mul a1, s4, s3
  check a1, -21, 8
  mulhu a1, s0, s3
  check a1, 1, 9
  div a1, s4, s3
  check a1, -2, 10
  rem a1, s4, s3
  check a1, -1, 11
  divu a1, s4, s3
  check a1, 0x55555553, 12
  remu a1, s4, s3
  check a1, 0, 13
  div a1, s3, zero
  check a1, -1, 14
  divu a1, s3, zero
  check a1, 0xffffffff, 15
  rem a1, s4, zero
  check a1, -7, 16
  remu a1, s4, zero
  check a1, -7, 17
  div a1, s0, s1
  check a1, 0x80000000, 18
  rem a1, s0, s1
  check a1, 0, 19
  divu a1, s0, s1
  check a1, 0, 20
  remu a1, s0, s1
  check a1, 0x80000000, 21
  /* back-to-back dependent multiply and divide */
  mul a2, s3, s3
  mul a2, a2, s3
  div a3, a2, s3
  rem a4, a2, a3
  check a2, 27, 22
  check a3, 9, 23
  check a4, 0, 24
  pass
