/* F extension: every arithmetic, sign-injection, minimum/maximum, compare, classify and move
 * instruction on exact operands, with the flags each raises (RISC-V F extension, IEEE 754).
 * Operands: 1.5, 2.25 and their results are exact in binary32, so every rounding mode gives
 * the same value and no flag; the NaN, signed-zero and classification cases follow the
 * specification's tables. */
#include "od_fp_test.h"

#define F_1P5    0x3fc00000
#define F_M1P5   0xbfc00000
#define F_2P25   0x40100000
#define F_M2P25  0xc0100000
#define F_3P75   0x40700000
#define F_3P375  0x40580000
#define F_4P875  0x409c0000
#define F_1P875  0x3ff00000

TEST_BEGIN
  fsflags zero
  fset f1, F_1P5
  fset f2, F_2P25
  fset f3, F_1P5

  /* Arithmetic, exact results. */
  fadd.s f10, f1, f2
  fcheck f10, F_3P75, 1
  fsub.s f11, f10, f2
  fcheck f11, F_1P5, 2
  fmul.s f12, f1, f2
  fcheck f12, F_3P375, 3
  fdiv.s f13, f12, f1
  fcheck f13, F_2P25, 4
  fsqrt.s f14, f2
  fcheck f14, F_1P5, 5
  fmadd.s f15, f1, f2, f3
  fcheck f15, F_4P875, 6
  fmsub.s f16, f1, f2, f3
  fcheck f16, F_1P875, 7
  fnmsub.s f17, f1, f2, f3
  fcheck f17, 0xbff00000, 8
  fnmadd.s f18, f1, f2, f3
  fcheck f18, 0xc09c0000, 9
  flags_check 0, 10

  /* Sign injection: the bits move unchanged, NaN payloads included. */
  fset f4, F_M2P25
  fsgnj.s f20, f1, f4
  fcheck f20, F_M1P5, 11
  fsgnjn.s f20, f1, f4
  fcheck f20, F_1P5, 12
  fsgnjx.s f20, f1, f4
  fcheck f20, F_M1P5, 13
  fsgnjx.s f20, f20, f4
  fcheck f20, F_1P5, 14
  fneg.s f20, f2
  fcheck f20, F_M2P25, 15
  fabs.s f20, f4
  fcheck f20, F_2P25, 16
  fset f5, 0x7fc12345
  fsgnjn.s f20, f5, f5
  fcheck f20, 0xffc12345, 17
  fset f6, F_SNAN
  fabs.s f20, f6
  fcheck f20, F_SNAN, 18
  flags_check 0, 19

  /* Minimum and maximum: -0 < +0; a NaN operand gives the other one; two NaNs give the
   * canonical NaN; a signaling NaN raises NV. */
  fset f7, F_NZERO
  fset f8, F_PZERO
  fset f9, F_ONE
  fset f21, F_QNAN
  fmin.s f20, f7, f8
  fcheck f20, F_NZERO, 20
  fmin.s f20, f8, f7
  fcheck f20, F_NZERO, 21
  fmax.s f20, f7, f8
  fcheck f20, F_PZERO, 22
  fmax.s f20, f8, f7
  fcheck f20, F_PZERO, 23
  fmin.s f20, f1, f2
  fcheck f20, F_1P5, 24
  fmax.s f20, f1, f2
  fcheck f20, F_2P25, 25
  fmax.s f20, f4, f20
  fcheck f20, F_2P25, 26
  fmin.s f20, f21, f9
  fcheck f20, F_ONE, 27
  fmax.s f20, f9, f5
  fcheck f20, F_ONE, 28
  fmax.s f20, f21, f5
  fcheck f20, F_QNAN, 29
  flags_check 0, 30
  fmin.s f20, f6, f9
  fcheck f20, F_ONE, 31
  flags_check FL_NV, 32
  fmax.s f20, f6, f6
  fcheck f20, F_QNAN, 33
  flags_check FL_NV, 34

  /* Compares: FEQ is quiet (NV only for a signaling NaN), FLT and FLE signal on any NaN. */
  feq.s a1, f9, f9
  check a1, 1, 40
  flt.s a1, f1, f2
  check a1, 1, 41
  flt.s a1, f2, f1
  check a1, 0, 42
  fle.s a1, f2, f1
  check a1, 0, 43
  fle.s a1, f1, f3
  check a1, 1, 44
  feq.s a1, f7, f8
  check a1, 1, 45
  flt.s a1, f7, f8
  check a1, 0, 46
  fle.s a1, f8, f7
  check a1, 1, 47
  flt.s a1, f4, f1
  check a1, 1, 48
  flags_check 0, 49
  feq.s a1, f21, f21
  check a1, 0, 50
  flags_check 0, 51
  flt.s a1, f21, f9
  check a1, 0, 52
  flags_check FL_NV, 53
  fle.s a1, f9, f21
  check a1, 0, 54
  flags_check FL_NV, 55
  feq.s a1, f6, f9
  check a1, 0, 56
  flags_check FL_NV, 57

  /* Classification: one bit for each of the ten classes. */
  fset f22, F_NINF
  fclass.s a1, f22
  check a1, 0x001, 60
  fclass.s a1, f4
  check a1, 0x002, 61
  fset f22, 0x80000001
  fclass.s a1, f22
  check a1, 0x004, 62
  fclass.s a1, f7
  check a1, 0x008, 63
  fclass.s a1, f8
  check a1, 0x010, 64
  fset f22, F_MINSUB
  fclass.s a1, f22
  check a1, 0x020, 65
  fclass.s a1, f1
  check a1, 0x040, 66
  fset f22, F_PINF
  fclass.s a1, f22
  check a1, 0x080, 67
  fclass.s a1, f6
  check a1, 0x100, 68
  fclass.s a1, f21
  check a1, 0x200, 69
  fclass.s a1, f5
  check a1, 0x200, 70
  flags_check 0, 71

  /* Moves keep every bit (a signaling NaN stays signaling). */
  li a2, 0x7f800001
  fmv.w.x f23, a2
  fmv.x.w a3, f23
  check a3, 0x7f800001, 80
  li a2, 0xdeadbeef
  fmv.w.x f23, a2
  fmv.x.w a3, f23
  check a3, 0xdeadbeef, 81
  fclass.s a1, f23
  check a1, 0x002, 82
  flags_check 0, 83

  /* FP to integer results written to x0 are discarded. */
  feq.s zero, f9, f9
  fmv.x.w zero, f9
  check zero, 0, 84
  pass
