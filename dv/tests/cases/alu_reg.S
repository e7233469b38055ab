/* Integer register-register and register-immediate ALU operations (RV32I OP and OP-IMM):
 * ADD, SUB, SLT, SLTU, XOR, OR, AND and their immediate forms, with sign and overflow
 * corner values. Expected values from the RISC-V unprivileged specification. */
#include "od_test.h"

TEST_BEGIN
  li a1, 0x7fffffff
  li a2, 1
  add a3, a1, a2
  check a3, 0x80000000, 1
  sub a3, a2, a1
  check a3, 0x80000002, 2
  li a4, -1
  add a3, a4, a4
  check a3, -2, 3
  sub a3, zero, a4
  check a3, 1, 4
  slt a3, a4, a2
  check a3, 1, 5
  sltu a3, a4, a2
  check a3, 0, 6
  slt a3, a1, a4
  check a3, 0, 7
  sltu a3, a2, a4
  check a3, 1, 8
  li a5, 0x0ff00ff0
  li a6, 0x00ff00ff
  xor a3, a5, a6
  check a3, 0x0f0f0f0f, 9
  or a3, a5, a6
  check a3, 0x0fff0fff, 10
  and a3, a5, a6
  check a3, 0x00f000f0, 11
  addi a3, a1, 1
  check a3, 0x80000000, 12
  addi a3, zero, -2048
  check a3, -2048, 13
  addi a3, a3, 2047
  check a3, -1, 14
  slti a3, a4, 0
  check a3, 1, 15
  sltiu a3, a4, -1
  check a3, 0, 16
  sltiu a3, zero, 1
  check a3, 1, 17
  xori a3, a5, -1
  check a3, 0xf00ff00f, 18
  ori a3, a5, 0x70f
  check a3, 0x0ff00fff, 19
  andi a3, a5, -16
  check a3, 0x0ff00ff0, 20
  andi a3, a5, 0x0ff
  check a3, 0x000000f0, 21
  add zero, a1, a2
  check zero, 0, 22
  pass
