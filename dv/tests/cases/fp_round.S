/* F extension: the five static rounding modes and the dynamic mode (frm) on additions,
 * multiplications, divisions, square roots and conversions, and the conversions at the
 * integer limits (RISC-V F extension: out-of-range and NaN inputs give the saturated value
 * and NV; a NaN converts like +infinity). Expected values are exact binary32 roundings worked
 * from the operands: 1 + 2^-24 is the half-way point between 1 and 1 + 2^-23 (a tie),
 * 1 + 3 * 2^-25 lies above it and 1 + 2^-25 below it. */
#include "od_fp_test.h"

/* rcheck op, fd, fa, fb, rm, expected, flags, code: one rounding case. */
.macro rcheck2 op, fa, fb, rm, expected, flags, code
  \op f20, \fa, \fb, \rm
  fcheck f20, \expected, \code
  flags_check \flags, (\code + 500)
.endm

.macro rcheck1 op, fa, rm, expected, flags, code
  \op f20, \fa, \rm
  fcheck f20, \expected, \code
  flags_check \flags, (\code + 500)
.endm

/* Conversion to an integer register. */
.macro icheck op, fa, rm, expected, flags, code
  \op a1, \fa, \rm
  check a1, \expected, \code
  flags_check \flags, (\code + 500)
.endm

/* Conversion from an integer register. */
.macro xcheck op, val, rm, expected, flags, code
  li a2, \val
  \op f20, a2, \rm
  fcheck f20, \expected, \code
  flags_check \flags, (\code + 500)
.endm

TEST_BEGIN
  fsflags zero
  fsrmi zero, 0
  fset f1, F_ONE
  fset f2, 0x33800000   /* 2^-24 */
  fset f3, 0x33c00000   /* 3 * 2^-25 */
  fset f4, 0x33000000   /* 2^-25 */
  fset f5, 0xbf800000   /* -1 */
  fset f6, 0xb3800000   /* -2^-24 */
  fset f7, 0x3fc00000   /* 1.5 */

  /* Ties: 1 + 2^-24 */
  rcheck2 fadd.s, f1, f2, rne, 0x3f800000, FL_NX, 1
  rcheck2 fadd.s, f1, f2, rtz, 0x3f800000, FL_NX, 2
  rcheck2 fadd.s, f1, f2, rdn, 0x3f800000, FL_NX, 3
  rcheck2 fadd.s, f1, f2, rup, 0x3f800001, FL_NX, 4
  rcheck2 fadd.s, f1, f2, rmm, 0x3f800001, FL_NX, 5
  rcheck2 fadd.s, f5, f6, rne, 0xbf800000, FL_NX, 6
  rcheck2 fadd.s, f5, f6, rtz, 0xbf800000, FL_NX, 7
  rcheck2 fadd.s, f5, f6, rdn, 0xbf800001, FL_NX, 8
  rcheck2 fadd.s, f5, f6, rup, 0xbf800000, FL_NX, 9
  rcheck2 fadd.s, f5, f6, rmm, 0xbf800001, FL_NX, 10
  /* Above and below the half-way point */
  rcheck2 fadd.s, f1, f3, rne, 0x3f800001, FL_NX, 11
  rcheck2 fadd.s, f1, f3, rtz, 0x3f800000, FL_NX, 12
  rcheck2 fadd.s, f1, f3, rdn, 0x3f800000, FL_NX, 13
  rcheck2 fadd.s, f1, f3, rup, 0x3f800001, FL_NX, 14
  rcheck2 fadd.s, f1, f3, rmm, 0x3f800001, FL_NX, 15
  rcheck2 fadd.s, f1, f4, rne, 0x3f800000, FL_NX, 16
  rcheck2 fadd.s, f1, f4, rup, 0x3f800001, FL_NX, 17
  rcheck2 fadd.s, f1, f4, rmm, 0x3f800000, FL_NX, 18
  /* Subtraction to an exact zero: +0, and -0 when rounding down */
  rcheck2 fsub.s, f7, f7, rne, F_PZERO, 0, 19
  rcheck2 fsub.s, f7, f7, rtz, F_PZERO, 0, 20
  rcheck2 fsub.s, f7, f7, rup, F_PZERO, 0, 21
  rcheck2 fsub.s, f7, f7, rmm, F_PZERO, 0, 22
  rcheck2 fsub.s, f7, f7, rdn, F_NZERO, 0, 23

  /* Multiplication: (1 + 2^-23)^2 = 1 + 2^-22 + 2^-46 */
  fset f8, 0x3f800001
  rcheck2 fmul.s, f8, f8, rne, 0x3f800002, FL_NX, 30
  rcheck2 fmul.s, f8, f8, rtz, 0x3f800002, FL_NX, 31
  rcheck2 fmul.s, f8, f8, rdn, 0x3f800002, FL_NX, 32
  rcheck2 fmul.s, f8, f8, rup, 0x3f800003, FL_NX, 33
  rcheck2 fmul.s, f8, f8, rmm, 0x3f800002, FL_NX, 34

  /* Division: 1/3 and -1/3 (the bits past the significand are 1010...) */
  fset f9, 0x40400000   /* 3 */
  fset f10, 0xc0400000  /* -3 */
  rcheck2 fdiv.s, f1, f9, rne, 0x3eaaaaab, FL_NX, 40
  rcheck2 fdiv.s, f1, f9, rtz, 0x3eaaaaaa, FL_NX, 41
  rcheck2 fdiv.s, f1, f9, rdn, 0x3eaaaaaa, FL_NX, 42
  rcheck2 fdiv.s, f1, f9, rup, 0x3eaaaaab, FL_NX, 43
  rcheck2 fdiv.s, f1, f9, rmm, 0x3eaaaaab, FL_NX, 44
  rcheck2 fdiv.s, f1, f10, rdn, 0xbeaaaaab, FL_NX, 45
  rcheck2 fdiv.s, f1, f10, rup, 0xbeaaaaaa, FL_NX, 46
  rcheck2 fdiv.s, f1, f10, rtz, 0xbeaaaaaa, FL_NX, 47

  /* Square root of 2 (the binary32 value below the root is the nearest) */
  fset f11, F_TWO
  rcheck1 fsqrt.s, f11, rne, 0x3fb504f3, FL_NX, 50
  rcheck1 fsqrt.s, f11, rtz, 0x3fb504f3, FL_NX, 51
  rcheck1 fsqrt.s, f11, rdn, 0x3fb504f3, FL_NX, 52
  rcheck1 fsqrt.s, f11, rup, 0x3fb504f4, FL_NX, 53
  rcheck1 fsqrt.s, f11, rmm, 0x3fb504f3, FL_NX, 54

  /* Dynamic rounding mode: frm selects the mode of rm = dyn */
  fsrmi a3, 3
  check a3, 0, 60
  rcheck2 fadd.s, f1, f2, dyn, 0x3f800001, FL_NX, 61
  fsrmi a3, 4
  check a3, 3, 62
  rcheck2 fadd.s, f1, f2, dyn, 0x3f800001, FL_NX, 63
  rcheck2 fadd.s, f1, f4, dyn, 0x3f800000, FL_NX, 64
  fsrmi a3, 1
  check a3, 4, 65
  rcheck2 fadd.s, f1, f3, dyn, 0x3f800000, FL_NX, 66
  fsrmi 2
  rcheck2 fadd.s, f5, f6, dyn, 0xbf800001, FL_NX, 67
  rcheck2 fsub.s, f7, f7, dyn, F_NZERO, 0, 68
  rcheck1 fsqrt.s, f11, dyn, 0x3fb504f3, FL_NX, 69
  fsrmi 3
  rcheck1 fsqrt.s, f11, dyn, 0x3fb504f4, FL_NX, 70
  rcheck2 fmul.s, f8, f8, dyn, 0x3f800003, FL_NX, 71
  fset f12, 0x3f800800
  fset f13, 0x3f801000
  fmadd.s f20, f12, f12, f13, dyn
  fcheck f20, 0x40001001, 72
  flags_check FL_NX, 73
  fsrmi 0

  /* FP to signed integer: 2.5 and -2.5 in every mode */
  fset f14, 0x40200000
  fset f15, 0xc0200000
  icheck fcvt.w.s, f14, rne, 2, FL_NX, 80
  icheck fcvt.w.s, f14, rtz, 2, FL_NX, 81
  icheck fcvt.w.s, f14, rdn, 2, FL_NX, 82
  icheck fcvt.w.s, f14, rup, 3, FL_NX, 83
  icheck fcvt.w.s, f14, rmm, 3, FL_NX, 84
  icheck fcvt.w.s, f15, rne, -2, FL_NX, 85
  icheck fcvt.w.s, f15, rtz, -2, FL_NX, 86
  icheck fcvt.w.s, f15, rdn, -3, FL_NX, 87
  icheck fcvt.w.s, f15, rup, -2, FL_NX, 88
  icheck fcvt.w.s, f15, rmm, -3, FL_NX, 89
  fsrmi 2
  icheck fcvt.w.s, f14, dyn, 2, FL_NX, 90
  icheck fcvt.wu.s, f14, dyn, 2, FL_NX, 91
  fsrmi 0

  /* Signed limits */
  fset f16, 0xcf000000   /* -2^31: exact */
  icheck fcvt.w.s, f16, rtz, 0x80000000, 0, 100
  fset f16, 0x4f000000   /* 2^31: out of range */
  icheck fcvt.w.s, f16, rtz, 0x7fffffff, FL_NV, 101
  fset f16, 0x4effffff  /* 2^31 - 128 */
  icheck fcvt.w.s, f16, rtz, 0x7fffff80, 0, 102
  fset f16, 0x4f32d05e   /* 3e9 */
  icheck fcvt.w.s, f16, rne, 0x7fffffff, FL_NV, 103
  fset f16, 0xcf32d05e   /* -3e9 */
  icheck fcvt.w.s, f16, rne, 0x80000000, FL_NV, 104
  fset f16, F_PINF
  icheck fcvt.w.s, f16, rne, 0x7fffffff, FL_NV, 105
  fset f16, F_NINF
  icheck fcvt.w.s, f16, rne, 0x80000000, FL_NV, 106
  fset f16, F_QNAN
  icheck fcvt.w.s, f16, rne, 0x7fffffff, FL_NV, 107
  fset f16, 0xffc00001   /* negative NaN converts like +infinity */
  icheck fcvt.w.s, f16, rne, 0x7fffffff, FL_NV, 108
  fset f16, F_MINSUB
  icheck fcvt.w.s, f16, rne, 0, FL_NX, 109
  icheck fcvt.w.s, f16, rup, 1, FL_NX, 110
  fset f16, F_NZERO
  icheck fcvt.w.s, f16, rne, 0, 0, 111
  fset f16, 0xcf000001   /* just below -2^31 */
  icheck fcvt.w.s, f16, rtz, 0x80000000, FL_NV, 112

  /* Unsigned limits */
  fset f17, 0xbf800000   /* -1 */
  icheck fcvt.wu.s, f17, rtz, 0, FL_NV, 120
  fset f17, 0xbf000000   /* -0.5 rounds to zero: inexact, in range */
  icheck fcvt.wu.s, f17, rtz, 0, FL_NX, 121
  icheck fcvt.wu.s, f17, rdn, 0, FL_NV, 122
  fset f17, 0x4f800000   /* 2^32 */
  icheck fcvt.wu.s, f17, rtz, 0xffffffff, FL_NV, 123
  fset f17, 0x4f7fffff   /* 2^32 - 256 */
  icheck fcvt.wu.s, f17, rtz, 0xffffff00, 0, 124
  fset f17, F_QNAN
  icheck fcvt.wu.s, f17, rtz, 0xffffffff, FL_NV, 125
  fset f17, F_NINF
  icheck fcvt.wu.s, f17, rtz, 0, FL_NV, 126
  fset f17, F_PINF
  icheck fcvt.wu.s, f17, rtz, 0xffffffff, FL_NV, 127
  fset f17, 0x4f000000   /* 2^31 */
  icheck fcvt.wu.s, f17, rtz, 0x80000000, 0, 128

  /* Integer to FP: 2^31 - 1, -2^31, 2^32 - 1, 2^24 + 1 (a tie) in every mode */
  xcheck fcvt.s.w, 0x7fffffff, rne, 0x4f000000, FL_NX, 140
  xcheck fcvt.s.w, 0x7fffffff, rtz, 0x4effffff, FL_NX, 141
  xcheck fcvt.s.w, 0x7fffffff, rdn, 0x4effffff, FL_NX, 142
  xcheck fcvt.s.w, 0x7fffffff, rup, 0x4f000000, FL_NX, 143
  xcheck fcvt.s.w, 0x7fffffff, rmm, 0x4f000000, FL_NX, 144
  xcheck fcvt.s.w, 0x80000000, rne, 0xcf000000, 0, 145
  xcheck fcvt.s.w, -1, rne, 0xbf800000, 0, 146
  xcheck fcvt.s.w, 0, rne, F_PZERO, 0, 147
  xcheck fcvt.s.w, 0, rdn, F_PZERO, 0, 148
  xcheck fcvt.s.wu, 0xffffffff, rne, 0x4f800000, FL_NX, 149
  xcheck fcvt.s.wu, 0xffffffff, rtz, 0x4f7fffff, FL_NX, 150
  xcheck fcvt.s.wu, 0x80000000, rne, 0x4f000000, 0, 151
  xcheck fcvt.s.w, 0x01000001, rne, 0x4b800000, FL_NX, 152
  xcheck fcvt.s.w, 0x01000001, rtz, 0x4b800000, FL_NX, 153
  xcheck fcvt.s.w, 0x01000001, rdn, 0x4b800000, FL_NX, 154
  xcheck fcvt.s.w, 0x01000001, rup, 0x4b800001, FL_NX, 155
  xcheck fcvt.s.w, 0x01000001, rmm, 0x4b800001, FL_NX, 156
  xcheck fcvt.s.w, 0xfeffffff, rne, 0xcb800000, FL_NX, 157
  xcheck fcvt.s.w, 0xfeffffff, rdn, 0xcb800001, FL_NX, 158
  xcheck fcvt.s.w, 0xfeffffff, rup, 0xcb800000, FL_NX, 159
  xcheck fcvt.s.w, 0xfeffffff, rmm, 0xcb800001, FL_NX, 160
  xcheck fcvt.s.wu, 0x01000003, rne, 0x4b800002, FL_NX, 161
  fsrmi 3
  xcheck fcvt.s.w, 0x01000001, dyn, 0x4b800001, FL_NX, 162
  fsrmi 0
  pass
