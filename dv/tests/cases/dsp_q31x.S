/* MAC unit (custom-0), exact-rule forms (xop 3) and Q31 x Q31 rounded (xop 2)
 * (DSP extension chapter, section "Extended custom-0 operations"): the Q31 x Q31 floor and
 * rounded products at the corner table's values (0x8000_0000 squared, 0x7FFF_FFFF squared,
 * both ties, -1 x 2^-31, an asymmetric pair) and two other pairs, back-to-back accumulation on
 * one accumulator (forwarded in E2), the exact 41-bit sum across the guard bits with and
 * without V for the wrapping forms and clamped on the exact sum by the saturating forms (with
 * the xop 0 forms beside them, which clamp the wrapped sum), V read by FGET, by a V and a !V
 * predicate, in DSPFLAGS and DSPSTAT.SV, the exact rule on MAC2, MUL2, DOT4 and Q31 x Q15,
 * each form under a false predicate, and the reserved xop combinations. Every expected
 * value is worked out in the comments from the chapter's definitions; the scoreboard compares
 * every retired instruction with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

/* accumulator acc = 0, then the Q31 x Q31 form f3 (6 wrapping, 7 saturating), sub (4 MAC,
 * 5 MSU, 6 MUL) of xop on x[a], x[b]; fails unless acc = {hi8, lo} */
.macro q31x f3, sub, xop, acc, a, b, hi8, lo, code
  acc_clr \acc
  od_macx \f3, \sub, \xop, \acc, \a, \b
  xcheck_acc \acc, \hi8, \lo, \code
.endm

xtest_begin

  /* ---- Q31 x Q31 floor T = floor(P / 2^31) (MULWW.Q.X: f3 110 sub 6 xop 3) and rounded
   * R = floor((P + 2^30) / 2^31) (MULWWR.Q.X: f3 110 sub 6 xop 2), P = rs1 * rs2 exact */
  li s2, 0x7fffffff
  li s3, 0x80000000
  li s4, 0xffffffff
  li s5, 0x00000001
  li s6, 0x40000000
  li s7, 0xc0000000
  li s8, 0x00000003
  /* P = (2^31 - 1)^2 = 2^62 - 2^32 + 1; P / 2^31 = 2^31 - 2 + 2^-31: T = 0x7FFF_FFFE */
  q31x 6, 6, XOP_EXACT, 0, 18, 18, 0x00, 0x7ffffffe, 1
  check_znv 0, 0, 0, 3, 0, 1
  /* R: 2^31 - 2 + 2^-31 + 1/2 floors to 2^31 - 2 */
  q31x 6, 6, XOP_RND, 1, 18, 18, 0x00, 0x7ffffffe, 4
  /* the xop 0 MULWW.Q beside them floors each partial product: 2^31 - 3 */
  q31x 6, 6, 0, 2, 18, 18, 0x00, 0x7ffffffd, 6
  /* P = (-2^31)^2 = 2^62: T = R = 2^31 = 0x00_8000_0000, in the guard bits, V = 0 */
  q31x 6, 6, XOP_EXACT, 0, 19, 19, 0x00, 0x80000000, 8
  check_znv 0, 0, 0, 10, 0, 1
  q31x 6, 6, XOP_RND, 1, 19, 19, 0x00, 0x80000000, 11
  /* MULWWS.Q.X, MULWWRS.Q.X (f3 111): 2^31 clamps to 2^31 - 1, V = 1 */
  q31x 7, 6, XOP_EXACT, 2, 19, 19, 0x00, 0x7fffffff, 13
  check_znv 0, 0, 1, 15, 2, 1
  q31x 7, 6, XOP_RND, 3, 19, 19, 0x00, 0x7fffffff, 16
  check_znv 0, 0, 1, 18, 3, 1
  /* P = -2^31 (2^31 - 1) = -2^62 + 2^31: P / 2^31 = -2^31 + 1 exactly: T = R =
   * 0xFF_8000_0001, N = 1 */
  q31x 6, 6, XOP_EXACT, 0, 19, 18, 0xff, 0x80000001, 20
  check_znv 0, 1, 0, 22, 0, 1
  q31x 6, 6, XOP_RND, 0, 19, 18, 0xff, 0x80000001, 23
  /* P = -1: T = floor(-2^-31) = -1 = 0xFF_FFFF_FFFF; R = floor((2^30 - 1) / 2^31) = 0, Z */
  q31x 6, 6, XOP_EXACT, 0, 20, 21, 0xff, 0xffffffff, 25
  q31x 6, 6, XOP_RND, 1, 20, 21, 0x00, 0x00000000, 27
  check_znv 1, 0, 0, 29, 1, 1
  /* tie P = 2^30: T = floor(1/2) = 0; R = floor(1) = 1 (half up) */
  q31x 6, 6, XOP_EXACT, 0, 22, 21, 0x00, 0x00000000, 30
  q31x 6, 6, XOP_RND, 0, 22, 21, 0x00, 0x00000001, 32
  /* tie P = -2^30: T = floor(-1/2) = -1; R = floor(0) = 0 (half up) */
  q31x 6, 6, XOP_EXACT, 0, 23, 21, 0xff, 0xffffffff, 34
  q31x 6, 6, XOP_RND, 0, 23, 21, 0x00, 0x00000000, 36
  /* P = 3 * 2^30: T = floor(3/2) = 1; R = floor(2) = 2 */
  q31x 6, 6, XOP_EXACT, 0, 22, 24, 0x00, 0x00000001, 38
  q31x 6, 6, XOP_RND, 0, 22, 24, 0x00, 0x00000002, 40
  /* P = (2^31 - 1) x -(2^31 - 1) = -(2^62 - 2^32 + 1): P / 2^31 = -2^31 + 2 - 2^-31:
   * T = -2^31 + 1 = 0xFF_8000_0001; R = floor(-2^31 + 2 + 1/2 - 2^-31) = 0xFF_8000_0002 */
  li s9, 0x80000001
  q31x 6, 6, XOP_EXACT, 0, 18, 25, 0xff, 0x80000001, 42
  q31x 6, 6, XOP_RND, 0, 18, 25, 0xff, 0x80000002, 44
  /* 0x1234_5678 x 0x9ABC_DEF0 (305419896 x -1698898192): P = -518877309115228032 =
   * 0xF8CC_93D6_242D_2080; P >> 31 = -241621076 = 0xFF_F199_27AC (bit 30 of P is 0, so R is
   * the same) */
  li s10, 0x12345678
  li s11, 0x9abcdef0
  q31x 6, 6, XOP_EXACT, 0, 26, 27, 0xff, 0xf19927ac, 46
  q31x 6, 6, XOP_RND, 0, 26, 27, 0xff, 0xf19927ac, 48
  /* MSU forms on 0 (f3 110 sub 5): -T of (2^31 - 1)^2 = -(2^31 - 2) = 0xFF_8000_0002;
   * -R of 3 * 2^30 = -2 */
  q31x 6, 5, XOP_EXACT, 0, 18, 18, 0xff, 0x80000002, 50
  q31x 6, 5, XOP_RND, 0, 22, 24, 0xff, 0xfffffffe, 52

  /* ---- back-to-back accumulation on a0, each forwarded from W into the next E2:
   * 3 x (2^31 - 2) = 3 * 2^31 - 6 = 0x01_7FFF_FFFA (xop 0 would give 3 * (2^31 - 3)) */
  acc_clr 0
  od_macx 6, 4, XOP_EXACT, 0, 18, 18
  od_macx 6, 4, XOP_EXACT, 0, 18, 18
  od_macx 6, 4, XOP_EXACT, 0, 18, 18
  xcheck_acc 0, 0x01, 0x7ffffffa, 54
  /* then MSUWW.Q.X: 0x01_7FFF_FFFA - (2^31 - 2) = 2^32 - 4 = 0x00_FFFF_FFFC, and MACWWR.Q.X
   * of the tie 2^30: + 1 = 0x00_FFFF_FFFD */
  od_macx 6, 5, XOP_EXACT, 0, 18, 18
  od_macx 6, 4, XOP_RND, 0, 22, 21
  xcheck_acc 0, 0x00, 0xfffffffd, 56
  /* MSUWWR.Q.X of -2^30 (tie): R = 0, the accumulator is unchanged */
  od_macx 6, 5, XOP_RND, 0, 23, 21
  xcheck_acc 0, 0x00, 0xfffffffd, 58

  /* ---- the exact 41-bit sum across the guard bits */
  /* wrapping, no overflow: 0x00_7FFF_FFFF + 2^31 (0x8000_0000 squared) = 0x00_FFFF_FFFF,
   * V = 0 */
  xset_acc 1, 0x7fffffff, 0x00
  od_macx 6, 4, XOP_EXACT, 1, 19, 19
  xcheck_acc 1, 0x00, 0xffffffff, 60
  check_znv 0, 0, 0, 62, 1, 1
  /* saturating on the same start: E = 2^32 - 1 clamps to 2^31 - 1, V = 1 */
  xset_acc 1, 0x7fffffff, 0x00
  od_macx 7, 4, XOP_EXACT, 1, 19, 19
  xcheck_acc 1, 0x00, 0x7fffffff, 63
  check_znv 0, 0, 1, 65, 1, 1
  /* wrapping overflow: a1 = 2^39 - 1 = 0x7F_FFFF_FFFF, + 2^31: E = 2^39 + 2^31 - 1 lies
   * above 2^39 - 1; stored E - 2^40 = 0x80_7FFF_FFFF, N = 1, V = 1 */
  csrw OD_CSR_DSPSTAT, zero
  xset_acc 1, 0xffffffff, 0x7f
  od_macx 6, 4, XOP_EXACT, 1, 19, 19
  check_znv 0, 1, 1, 66, 1, 1
  xcheck_acc 1, 0x80, 0x7fffffff, 67
  /* V of a1 in DSPFLAGS bit 10 + 3 = 13, and DSPSTAT.SV */
  csrr t1, OD_CSR_DSPFLAGS
  srli t1, t1, 13
  andi t1, t1, 1
  check t1, 1, 69
  csrr t1, OD_CSR_DSPSTAT
  check t1, 1, 70
  /* a V predicate (11) on a1 executes, a !V predicate (14) does not: ACC.CLR under !V is
   * off, ACC.WLO of 5 under V writes a1 = {0x80, 5} and V = 0 */
  acc_clr 1, 14
  xcheck_acc 1, 0x80, 0x7fffffff, 71
  li t2, 5
  acc_wlo 1, 7, 11
  xcheck_acc 1, 0x00, 0x00000005, 73
  /* the xop 0 MACWW.Q beside it: the same wrapped value, V = 0 (a write replaces V) */
  xset_acc 1, 0xffffffff, 0x7f
  od_mac 6, 4, 1, 19, 19
  check_znv 0, 1, 0, 75, 1, 1
  xcheck_acc 1, 0x80, 0x7fffffff, 76
  /* wrapping overflow below: a2 = -2^39 = 0x80_0000_0000, MSUWW.Q.X of 2^31: E = -2^39 - 2^31;
   * stored E + 2^40 = 2^39 - 2^31 = 0x7F_8000_0000, N = 0, V = 1 */
  xset_acc 2, 0x00000000, 0x80
  od_macx 6, 5, XOP_EXACT, 2, 19, 19
  check_znv 0, 0, 1, 78, 2, 1
  xcheck_acc 2, 0x7f, 0x80000000, 79
  /* saturating on the exact sum below: a2 = -2^39, MACWWS.Q.X of 0x8000_0000 x 0x7FFF_FFFF
   * (T = -2^31 + 1): E = -2^39 - 2^31 + 1 clamps to -2^31 = 0xFF_8000_0000, V = 1. The xop 0
   * MACWWS.Q clamps the wrapped sum 2^39 - 2^31 + 1, positive: 0x00_7FFF_FFFF, the other
   * rail */
  xset_acc 2, 0x00000000, 0x80
  od_macx 7, 4, XOP_EXACT, 2, 19, 18
  check_znv 0, 1, 1, 81, 2, 1
  xcheck_acc 2, 0xff, 0x80000000, 82
  xset_acc 2, 0x00000000, 0x80
  od_mac 7, 4, 2, 19, 18
  xcheck_acc 2, 0x00, 0x7fffffff, 84
  /* the specification's example: a3 = 0x7F_FFFF_FFFF, rs1 = rs2 = 0x0000_8000, T = 2 x
   * (-2^15)^2 = 2^31: MAC2S.HQ.X (f3 001 sub 3 xop 3) 0x00_7FFF_FFFF, V = 1; MAC2S.HQ
   * 0xFF_8000_0000, V = 1; MAC2.HQ.X 0x80_7FFF_FFFF, V = 1; MAC2.HQ the same, V = 0 */
  li a4, 0x00008000
  xset_acc 3, 0xffffffff, 0x7f
  od_macx 1, 3, XOP_EXACT, 3, 14, 14
  check_znv 0, 0, 1, 86, 3, 1
  xcheck_acc 3, 0x00, 0x7fffffff, 87
  xset_acc 3, 0xffffffff, 0x7f
  od_mac 1, 3, 3, 14, 14
  check_znv 0, 1, 1, 89, 3, 1
  xcheck_acc 3, 0xff, 0x80000000, 90
  xset_acc 3, 0xffffffff, 0x7f
  od_macx 0, 3, XOP_EXACT, 3, 14, 14
  check_znv 0, 1, 1, 92, 3, 1
  xcheck_acc 3, 0x80, 0x7fffffff, 93
  xset_acc 3, 0xffffffff, 0x7f
  od_mac 0, 3, 3, 14, 14
  check_znv 0, 1, 0, 95, 3, 1
  xcheck_acc 3, 0x80, 0x7fffffff, 96

  /* ---- the exact rule on the other xop 3 forms */
  /* MUL2.H.X (f3 000 sub 2): 0x8000_8000 squared = 2^30 + 2^30 = 2^31, V = 0; MUL2S.H.X
   * clamps it to 2^31 - 1, V = 1 */
  li a5, 0x80008000
  od_macx 0, 2, XOP_EXACT, 0, 15, 15
  xcheck_acc 0, 0x00, 0x80000000, 98
  check_znv 0, 0, 0, 100, 0, 1
  od_macx 1, 2, XOP_EXACT, 0, 15, 15
  xcheck_acc 0, 0x00, 0x7fffffff, 101
  check_znv 0, 0, 1, 103, 0, 1
  /* DOT4.B.X (f3 000 sub 6): 0x8080_8080 squared = 4 x (-128)^2 = 2^16; from 2^39 - 1:
   * E = 2^39 + 2^16 - 1, stored E - 2^40 = 0x80_0000_FFFF, V = 1 */
  li a6, 0x80808080
  xset_acc 0, 0xffffffff, 0x7f
  od_macx 0, 6, XOP_EXACT, 0, 16, 16
  check_znv 0, 1, 1, 104, 0, 1
  xcheck_acc 0, 0x80, 0x0000ffff, 105
  /* MACWLS.Q.X (f3 101 sub 0): 0x8000_0000 x (rs2.h0 = 0x8000) = 2^46, / 2^15 = 2^31; from
   * 2^39 - 1 the exact sum clamps to 2^31 - 1, V = 1 (xop 0 clamps the negative wrapped sum
   * to -2^31) */
  li a7, 0x00008000
  xset_acc 0, 0xffffffff, 0x7f
  od_macx 5, 0, XOP_EXACT, 0, 19, 17
  check_znv 0, 0, 1, 107, 0, 1
  xcheck_acc 0, 0x00, 0x7fffffff, 108
  xset_acc 0, 0xffffffff, 0x7f
  od_mac 5, 0, 0, 19, 17
  xcheck_acc 0, 0xff, 0x80000000, 110
  /* MACWL.Q.X (f3 100 sub 0) inside the range: 0x4000_0000 x 1 = 2^30, / 2^15 = 2^15,
   * V = 0 */
  acc_clr 0
  od_macx 4, 0, XOP_EXACT, 0, 22, 21
  xcheck_acc 0, 0x00, 0x00008000, 112
  check_znv 0, 0, 0, 114, 0, 1

  /* ---- each form under a false predicate (FCLR f0, predicate 1): no write, flags kept */
  od_flop 5, 0, 0, 0
  acc_clr 0                  /* Z = 1, N = 0, V = 0 */
  od_macx 6, 6, XOP_EXACT, 0, 18, 18, 1   /* MULWW.Q.X off */
  od_macx 7, 6, XOP_RND, 0, 19, 19, 1   /* MULWWRS.Q.X off */
  od_macx 1, 3, XOP_EXACT, 0, 14, 14, 1   /* MAC2S.HQ.X off */
  check_znv 1, 0, 0, 127, 0, 1
  xcheck_acc 0, 0x00, 0x00000000, 128
  /* and under a true one (f1 = 1, predicate 2) */
  od_flop 4, 1, 0, 0         /* FSET f1 */
  od_macx 6, 6, XOP_EXACT, 0, 18, 18, 2
  xcheck_acc 0, 0x00, 0x7ffffffe, 132

  /* ---- reserved combinations: illegal (cause 2), also under a false predicate */
  illegal_xr 0x0B, 6, 0, (4 * XOP_RND), 11, 12, 0, 140   /* xop 2 with f3 110 sub 0 */
  illegal_xr 0x0B, 7, 7, (4 * XOP_RND), 11, 12, 0, 141   /* xop 2 with f3 111 sub 7 */
  illegal_xr 0x0B, 0, 4, (4 * XOP_RND), 11, 12, 0, 142   /* xop 2 with f3 000 */
  illegal_xr 0x0B, 6, 7, (4 * XOP_EXACT), 11, 12, 0, 143   /* xop 3 with f3 110 sub 7 */
  illegal_xr 0x0B, 7, 7, (4 * XOP_EXACT), 11, 12, 1, 144  /* xop 3, f3 111 sub 7, pred. off */
  illegal_xr 0x0B, 0, 0, 24, 11, 12, 0, 145  /* xop 6 */
  illegal_xr 0x0B, 6, 4, 28, 11, 12, 1, 146  /* xop 7, predicate false */
  illegal_xr 0x0B, 6, 4, (4 * XOP_EXACT), 11, 12, 15, 147  /* MACWW.Q.X with predicate 15 */
xtest_end
