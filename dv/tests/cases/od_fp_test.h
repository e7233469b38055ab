/* od_fp_test.h: helpers of the F-extension test programs.
 *
 * Values are IEEE 754 binary32 bit patterns. fset loads a pattern into an FP register through
 * FMV.W.X; fcheck compares an FP register with a pattern through FMV.X.W (both move the bits
 * unchanged); flags_check compares fflags with a value and clears it. All three use t5 as
 * scratch (and check uses t6). Exception flags in fflags: NV 0x10, DZ 0x08, OF 0x04, UF 0x02,
 * NX 0x01.
 */
#ifndef OD_FP_TEST_H
#define OD_FP_TEST_H

#include "od_test.h"

#define FL_NV 0x10
#define FL_DZ 0x08
#define FL_OF 0x04
#define FL_UF 0x02
#define FL_NX 0x01

/* Frequently used binary32 patterns. */
#define F_ONE      0x3f800000
#define F_TWO      0x40000000
#define F_HALF     0x3f000000
#define F_PZERO    0x00000000
#define F_NZERO    0x80000000
#define F_PINF     0x7f800000
#define F_NINF     0xff800000
#define F_QNAN     0x7fc00000  /* the canonical NaN */
#define F_SNAN     0x7f800001
#define F_MAX      0x7f7fffff
#define F_MINSUB   0x00000001
#define F_MINNORM  0x00800000

.macro fset freg, bits
  li t5, \bits
  fmv.w.x \freg, t5
.endm

.macro fcheck freg, bits, code
  fmv.x.w t5, \freg
  check t5, \bits, \code
.endm

.macro flags_check val, code
  csrrw t5, fflags, zero
  check t5, \val, \code
.endm

#endif
