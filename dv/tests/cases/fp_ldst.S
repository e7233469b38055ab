/* F extension loads and stores: FLW and FSW with positive and negative offsets, the
 * compressed forms C.FLW, C.FSW (f8..f15, base x8..x15, offsets 0..124), C.FLWSP and C.FSWSP
 * (any FP register, sp-relative offsets 0..252); the 32 bits move unchanged (NaN payloads,
 * signaling NaNs); FP stores forward to FP and integer loads through the store buffer. */
#include "od_fp_test.h"

  .data
  .balign 8
buf:
  .word 0x3f800000, 0x7f800001, 0xffc12345, 0x80000001
  .word 0x00000000, 0x00000000, 0x00000000, 0x00000000
  .word 0x00000000, 0x00000000, 0x00000000, 0x00000000
  .fill 32, 4, 0

TEST_BEGIN
  la s0, buf
  /* 32-bit forms */
  flw f1, 0(s0)
  flw f2, 4(s0)
  flw f3, 8(s0)
  flw f4, 12(s0)
  fcheck f1, F_ONE, 1
  fcheck f2, F_SNAN, 2
  fcheck f3, 0xffc12345, 3
  fcheck f4, 0x80000001, 4
  fsw f4, 16(s0)
  fsw f3, 20(s0)
  fsw f2, 24(s0)
  fsw f1, 28(s0)
  lw a1, 16(s0)
  check a1, 0x80000001, 5
  lw a1, 20(s0)
  check a1, 0xffc12345, 6
  lw a1, 24(s0)
  check a1, F_SNAN, 7
  lw a1, 28(s0)
  check a1, F_ONE, 8
  addi s1, s0, 32
  fsw f2, -4(s1)
  flw f5, -4(s1)
  fcheck f5, F_SNAN, 9
  flw f31, -32(s1)
  fcheck f31, F_ONE, 10
  fsw f31, 2044(s0)
  lw a1, 2044(s0)
  check a1, F_ONE, 11
  /* FP store to FP load and to byte loads through the store buffer */
  fset f6, 0x11223344
  fsw f6, 32(s0)
  flw f7, 32(s0)
  fcheck f7, 0x11223344, 12
  lbu a1, 33(s0)
  check a1, 0x33, 13
  lhu a1, 34(s0)
  check a1, 0x1122, 14
  sh zero, 34(s0)
  flw f7, 32(s0)
  fcheck f7, 0x00003344, 15
  flags_check 0, 16

  /* Compressed forms */
  .option push
  .option rvc
  mv a5, s0
  c.flw f8, 0(a5)
  c.flw f9, 4(a5)
  c.flw f15, 124(a5)
  fcheck f8, F_ONE, 20
  fcheck f9, F_SNAN, 21
  fcheck f15, 0, 22
  fset f10, 0xcafef00d
  c.fsw f10, 40(a5)
  c.fsw f9, 124(a5)
  c.flw f11, 40(a5)
  fcheck f11, 0xcafef00d, 23
  lw a1, 124(a5)
  check a1, F_SNAN, 24
  addi sp, sp, -256
  fset f20, 0x01234567
  fset f21, 0x89abcdef
  c.fswsp f20, 0(sp)
  c.fswsp f21, 252(sp)
  c.flwsp f22, 0(sp)
  c.flwsp f0, 252(sp)
  fcheck f22, 0x01234567, 25
  fcheck f0, 0x89abcdef, 26
  lw a1, 252(sp)
  check a1, 0x89abcdef, 27
  /* Compressed load immediately used by a compressed-encoded pair partner */
  c.flwsp f23, 0(sp)
  fadd.s f24, f23, f23
  fcheck f24, 0x01a34567, 28
  addi sp, sp, 256
  .option pop

  pass
