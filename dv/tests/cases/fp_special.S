/* F extension: special operands and results. Invalid operations give the canonical NaN
 * 0x7fc00000 and NV; a NaN operand of an arithmetic operation gives the canonical NaN (NV only
 * for a signaling one); division by zero gives a signed infinity and DZ; overflow gives
 * infinity or the largest finite number by rounding mode, with OF and NX; subnormal inputs
 * and outputs are exact where representable, and UF is raised for a tiny inexact result
 * (tininess after rounding). The fused multiply-add rounds once. */
#include "od_fp_test.h"

.macro op2 op, fa, fb, rm, expected, flags, code
  \op f20, \fa, \fb, \rm
  fcheck f20, \expected, \code
  flags_check \flags, (\code + 500)
.endm

.macro op3 op, fa, fb, fc, rm, expected, flags, code
  \op f20, \fa, \fb, \fc, \rm
  fcheck f20, \expected, \code
  flags_check \flags, (\code + 500)
.endm

TEST_BEGIN
  fsflags zero
  fset f0, F_PZERO
  fset f1, F_ONE
  fset f2, F_TWO
  fset f3, F_HALF
  fset f4, F_PINF
  fset f5, F_NINF
  fset f6, F_QNAN
  fset f7, F_SNAN
  fset f8, 0x7fc12345   /* quiet NaN with a payload */
  fset f9, F_NZERO
  fset f10, 0xbf800000  /* -1 */
  fset f11, F_MAX
  fset f12, 0xff7fffff  /* -max */

  /* Invalid operations */
  op2 fdiv.s, f0, f0, rne, F_QNAN, FL_NV, 1
  op2 fsub.s, f4, f4, rne, F_QNAN, FL_NV, 2
  op2 fadd.s, f4, f5, rne, F_QNAN, FL_NV, 3
  op2 fmul.s, f0, f4, rne, F_QNAN, FL_NV, 4
  op2 fdiv.s, f4, f5, rne, F_QNAN, FL_NV, 5
  fsqrt.s f20, f10
  fcheck f20, F_QNAN, 6
  flags_check FL_NV, 7
  op3 fmadd.s, f4, f0, f1, rne, F_QNAN, FL_NV, 8
  /* infinity x 0 + quiet NaN still raises NV */
  op3 fmadd.s, f0, f4, f6, rne, F_QNAN, FL_NV, 9
  op3 fmadd.s, f1, f4, f5, rne, F_QNAN, FL_NV, 10

  /* NaN operands: the result is the canonical NaN, payloads are not propagated */
  op2 fadd.s, f8, f1, rne, F_QNAN, 0, 20
  op2 fmul.s, f1, f8, rne, F_QNAN, 0, 21
  op2 fadd.s, f7, f1, rne, F_QNAN, FL_NV, 22
  op2 fdiv.s, f1, f7, rne, F_QNAN, FL_NV, 23
  op3 fmadd.s, f1, f1, f8, rne, F_QNAN, 0, 24
  op3 fnmsub.s, f1, f1, f7, rne, F_QNAN, FL_NV, 25
  fsqrt.s f20, f8
  fcheck f20, F_QNAN, 26
  flags_check 0, 27
  fsqrt.s f20, f7
  fcheck f20, F_QNAN, 28
  flags_check FL_NV, 29
  fmin.s f20, f7, f8
  fcheck f20, F_QNAN, 30
  flags_check FL_NV, 31

  /* Division by zero and operations on infinities */
  op2 fdiv.s, f1, f0, rne, F_PINF, FL_DZ, 40
  op2 fdiv.s, f10, f0, rne, F_NINF, FL_DZ, 41
  op2 fdiv.s, f1, f9, rne, F_NINF, FL_DZ, 42
  op2 fdiv.s, f4, f0, rne, F_PINF, 0, 43
  op2 fdiv.s, f1, f4, rne, F_PZERO, 0, 44
  op2 fdiv.s, f10, f4, rne, F_NZERO, 0, 45
  op2 fadd.s, f4, f1, rne, F_PINF, 0, 46
  op2 fmul.s, f5, f10, rne, F_PINF, 0, 47
  fsqrt.s f20, f9
  fcheck f20, F_NZERO, 48
  fsqrt.s f20, f4
  fcheck f20, F_PINF, 49
  flags_check 0, 50

  /* Overflow */
  op2 fmul.s, f11, f2, rne, F_PINF, (FL_OF | FL_NX), 60
  op2 fmul.s, f11, f2, rtz, F_MAX, (FL_OF | FL_NX), 61
  op2 fmul.s, f11, f2, rdn, F_MAX, (FL_OF | FL_NX), 62
  op2 fmul.s, f11, f2, rup, F_PINF, (FL_OF | FL_NX), 63
  op2 fmul.s, f11, f2, rmm, F_PINF, (FL_OF | FL_NX), 64
  op2 fmul.s, f12, f2, rdn, F_NINF, (FL_OF | FL_NX), 65
  op2 fmul.s, f12, f2, rup, 0xff7fffff, (FL_OF | FL_NX), 66
  op2 fadd.s, f11, f11, rne, F_PINF, (FL_OF | FL_NX), 67
  op2 fdiv.s, f11, f3, rtz, F_MAX, (FL_OF | FL_NX), 68
  op3 fmadd.s, f11, f2, f12, rne, F_MAX, 0, 69

  /* Subnormals */
  fset f13, F_MINSUB
  fset f14, F_MINNORM
  fset f15, 0x00800001
  fset f16, 0x007fffff
  fset f17, 0x4b800000  /* 2^24 */
  fset f18, 0x00ffffff
  fset f19, 0x00400000
  op2 fadd.s, f13, f13, rne, 0x00000002, 0, 80
  op2 fadd.s, f16, f13, rne, F_MINNORM, 0, 81
  op2 fsub.s, f14, f13, rne, 0x007fffff, 0, 82
  op2 fmul.s, f14, f3, rne, 0x00400000, 0, 83
  op2 fmul.s, f13, f17, rne, 0x01000000, 0, 84
  op2 fdiv.s, f14, f2, rne, 0x00400000, 0, 85
  op2 fmul.s, f15, f3, rne, 0x00400000, (FL_UF | FL_NX), 86
  op2 fmul.s, f15, f3, rup, 0x00400001, (FL_UF | FL_NX), 87
  op2 fmul.s, f15, f3, rmm, 0x00400001, (FL_UF | FL_NX), 88
  op2 fmul.s, f15, f3, rtz, 0x00400000, (FL_UF | FL_NX), 89
  op2 fmul.s, f13, f3, rne, F_PZERO, (FL_UF | FL_NX), 90
  op2 fmul.s, f13, f3, rup, F_MINSUB, (FL_UF | FL_NX), 91
  op2 fdiv.s, f13, f2, rdn, F_PZERO, (FL_UF | FL_NX), 92
  /* 0x00ffffff / 2 is tiny before and after rounding with an unbounded exponent, and
   * rounds up to the smallest normal number: UF and NX. */
  op2 fmul.s, f18, f3, rne, F_MINNORM, (FL_UF | FL_NX), 93
  op3 fmadd.s, f19, f2, f19, rne, 0x00c00000, 0, 94
  fset f23, 0x00000002  /* 2^-148 */
  fsqrt.s f20, f23
  fcheck f20, 0x1a800000, 95
  flags_check 0, 96
  fsqrt.s f20, f13
  fcheck f20, 0x1a3504f3, 97
  flags_check FL_NX, 98
  fmin.s f20, f13, f0
  fcheck f20, F_PZERO, 99
  fmax.s f20, f13, f0
  fcheck f20, F_MINSUB, 100
  flt.s a1, f0, f13
  check a1, 1, 101
  flags_check 0, 102

  /* Fused multiply-add: a = 1 + 2^-12, a * a = 1 + 2^-11 + 2^-24 exactly. The fused
   * a * a - (1 + 2^-11) is exactly 2^-24; a separately rounded product (a tie, rounded to
   * even) would give 0. */
  fset f21, 0x3f800800
  fset f22, 0x3f801000
  op3 fmsub.s, f21, f21, f22, rne, 0x33800000, 0, 110
  op3 fnmadd.s, f21, f21, f22, rne, 0xc0001000, FL_NX, 111
  op3 fnmsub.s, f21, f21, f22, rne, 0xb3800000, 0, 112
  op3 fmadd.s, f21, f21, f22, rup, 0x40001001, FL_NX, 113
  op3 fmadd.s, f21, f21, f22, rtz, 0x40001000, FL_NX, 114
  /* Exact cancellation: +0, or -0 when rounding down */
  op3 fmsub.s, f1, f1, f1, rne, F_PZERO, 0, 115
  op3 fmsub.s, f1, f1, f1, rdn, F_NZERO, 0, 116
  /* Product underflows, addend dominates */
  op3 fmadd.s, f13, f13, f1, rne, F_ONE, FL_NX, 117
  op3 fmadd.s, f13, f13, f1, rup, 0x3f800001, FL_NX, 118
  pass
