/* SLLS.W (custom-1, funct3 100, sub 3): saturating left shift of rs1 by rs2[4:0], every
 * amount from 0 to 31 meaning what it says (DSP-extension chapter, custom-1 table). Amounts
 * of 16 and more, results that fit (positive and negative, up to -2^31 exactly), a result
 * that overflows, and an amount register with bits above [4:0]. Expected values follow the
 * table. */
#include "od_test.h"
#include "od_dsp_asm.h"

.macro slls_w a, b, expect, code
  li a1, \a
  li a2, \b
  od_simd 4, 3, 10, 11, 12
  check a0, \expect, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  slls_w 1, 20, 0x00100000, 1
  slls_w 3, 16, 0x00030000, 2
  slls_w -1, 31, 0x80000000, 3
  slls_w -3, 24, 0xfd000000, 4
  slls_w 0x00005555, 16, 0x55550000, 5
  slls_w 0x00008000, 17, 0x7fffffff, 6
  slls_w 1, 0x21, 0x00000002, 7
  slls_w 0x12345678, 0, 0x12345678, 8
  .option pop
  pass
