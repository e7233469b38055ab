/* Shifts (RV32I): SLL, SRL, SRA by register (only rs2[4:0] counts) and SLLI, SRLI, SRAI,
 * with shift amounts 0, 1 and 31 and sign-bit patterns. */
#include "od_test.h"

TEST_BEGIN
  li a1, 0x80000001
  li a2, 0xffffffe1          /* shift amount 1: only bits [4:0] are used */
  sll a3, a1, a2
  check a3, 0x00000002, 1
  srl a3, a1, a2
  check a3, 0x40000000, 2
  sra a3, a1, a2
  check a3, 0xc0000000, 3
  li a2, 31
  sll a3, a1, a2
  check a3, 0x80000000, 4
  srl a3, a1, a2
  check a3, 1, 5
  sra a3, a1, a2
  check a3, -1, 6
  li a2, 32                  /* amount 0 */
  sll a3, a1, a2
  check a3, 0x80000001, 7
  sra a3, a1, a2
  check a3, 0x80000001, 8
  slli a3, a1, 0
  check a3, 0x80000001, 9
  slli a3, a1, 31
  check a3, 0x80000000, 10
  srli a3, a1, 31
  check a3, 1, 11
  srai a3, a1, 31
  check a3, -1, 12
  li a1, 0x7ffffff0
  srai a3, a1, 4
  check a3, 0x07ffffff, 13
  srli a3, a1, 4
  check a3, 0x07ffffff, 14
  slli a3, a1, 4
  check a3, 0xffffff00, 15
  pass
