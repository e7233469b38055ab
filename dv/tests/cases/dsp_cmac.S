/* MAC unit (custom-0), complex Q15 multiply-accumulate into an accumulator pair (xop 1) and
 * the complex multiply into a packed GPR (CMULR.HQ, CMULRJ.HQ), from the DSP extension
 * chapter, section "Extended custom-0 operations": every sub-form with and without
 * saturation, the conjugate forms on an operand pair whose results tell the signs of each
 * cross product apart, the (-1 - i) corners, the exact rule on each accumulator on its own
 * (V of the real and of the imaginary part apart), back-to-back on one pair and interleaved
 * with the other pair, the next custom-0 instruction reading either accumulator of the pair
 * (forwarded from W), the flag register a[k] of a dynamic predicate, a false predicate, the
 * rounding ties and both clamps of CMULR, and the reserved encodings. Expected values are
 * worked out in the comments (operands as fractions of 2^15, accumulators in Q31); the
 * scoreboard compares every retired instruction with the reference model. The chapter
 * specifies these forms as not built in this release, where they decode as illegal. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

/* complex form f3 (0 wrapping, 1 saturating), sub of xop 1 into the pair k, k + 1 */
.macro cmac f3, sub, k, a, b, p=0
  od_macx \f3, \sub, XOP_CPLX, \k, \a, \b, \p
.endm

xtest_begin
  /* x = 0.5 + 0.25i (s2 = 0x2000_4000), y = 0.75 - 0.25i (s3 = 0xE000_6000):
   * rr = 2 x 0x4000 x 0x6000 = 0x3000_0000, ii = 2 x 0x2000 x -0x2000 = -0x0800_0000,
   * ri = 2 x 0x4000 x -0x2000 = -0x1000_0000, ir = 2 x 0x2000 x 0x6000 = 0x1800_0000 */
  li s2, 0x20004000
  li s3, 0xe0006000
  /* CMUL.HQ (sub 2): re = rr - ii = 0x3800_0000 (0.4375), im = ri + ir = 0x0800_0000
   * (0.0625): x y = 0.375 + 0.0625 + (0.1875 - 0.125)i */
  cmac 0, 2, 0, 18, 19
  xcheck_acc 0, 0x00, 0x38000000, 1
  xcheck_acc 1, 0x00, 0x08000000, 3
  /* CMULJ.HQ (sub 5): re = rr + ii = 0x2800_0000, im = ir - ri = 0x2800_0000:
   * x conj(y) = 0.3125 + 0.3125i */
  cmac 0, 5, 2, 18, 19
  xcheck_acc 2, 0x00, 0x28000000, 5
  xcheck_acc 3, 0x00, 0x28000000, 7
  /* the operands exchanged: y conj(x) = conj(x conj(y)): re 0x2800_0000, im -0x2800_0000 */
  cmac 0, 5, 2, 19, 18
  xcheck_acc 2, 0x00, 0x28000000, 9
  xcheck_acc 3, 0xff, 0xd8000000, 11
  check_znv 0, 1, 0, 13, 3, 1
  check_znv 0, 0, 0, 14, 2, 1

  /* ---- back-to-back on the pair (a0, a1), interleaved with (a2, a3) */
  acc_clr 0
  acc_clr 1
  acc_clr 2
  acc_clr 3
  cmac 0, 0, 0, 18, 19       /* CMAC: (0x3800_0000, 0x0800_0000) */
  cmac 0, 0, 0, 18, 19       /* (0x7000_0000, 0x1000_0000) */
  cmac 0, 3, 2, 18, 19       /* CMACJ on (a2, a3): (0x2800_0000, 0x2800_0000) */
  cmac 0, 0, 0, 18, 19       /* (0xA800_0000, 0x1800_0000): into the guard bits, V = 0 */
  cmac 0, 3, 0, 18, 19       /* CMACJ: + (0x2800_0000, 0x2800_0000) = (0xD000_0000, 0x4000_0000) */
  cmac 0, 1, 0, 18, 19       /* CMSU: - (0x3800_0000, 0x0800_0000) = (0x9800_0000, 0x3800_0000) */
  cmac 0, 4, 0, 18, 19       /* CMSUJ: - (0x2800_0000, 0x2800_0000) = (0x7000_0000, 0x1000_0000) */
  cmac 0, 4, 2, 18, 19       /* CMSUJ on (a2, a3): back to (0, 0), Z of both */
  check_znv 1, 0, 0, 15, 2, 1
  check_znv 1, 0, 0, 16, 3, 1
  xcheck_acc 0, 0x00, 0x70000000, 17
  xcheck_acc 1, 0x00, 0x10000000, 19
  /* a complex MAC read at once by a MAC2.H on the imaginary accumulator (x y = (0x3800_0000,
   * 0x0800_0000) added; MAC2.H of 0x0001_0001 squared adds 1 + 1 = 2) and by ACC.ADD of the
   * real accumulator into the imaginary one */
  li s4, 0x00010001
  cmac 0, 0, 0, 18, 19       /* (0xA800_0000, 0x1800_0000) */
  mac2_h 1, 20, 20           /* a1 = 0x1800_0002 */
  xcheck_acc 1, 0x00, 0x18000002, 21
  cmac 0, 1, 0, 18, 19       /* (0x7000_0000, 0x1000_0002) */
  acc_add 1, 0               /* a1 = 0x1000_0002 + 0x7000_0000 = 0x8000_0002 */
  xcheck_acc 1, 0x00, 0x80000002, 23
  cmac 0, 2, 0, 18, 19       /* CMUL: (0x3800_0000, 0x0800_0000) */
  acc_add 0, 1               /* a0 = 0x3800_0000 + 0x0800_0000 = 0x4000_0000 */
  xcheck_acc 0, 0x00, 0x40000000, 25
  /* CMUL, then ACC.EXT.P of the pair at once: {a1 >> 16, a0 >> 16} = {0x0800, 0x3800} */
  cmac 0, 2, 0, 18, 19
  acc_ext_p 10, 0, 16
  check a0, 0x08003800, 27

  /* ---- corners: (-1 - i) (s5 = 0x8000_8000), (-1 + (1 - 2^-15)i) (s6 = 0x7FFF_8000) */
  li s5, 0x80008000
  li s6, 0x7fff8000
  /* (-1 - i)^2 = 2i: rr = ii = ri = ir = 2^31; CMUL re = 0 (Z), im = 2^32 = 0x01_0000_0000,
   * V = 0 on both; CMULS re = 0, im clamps to 0x7FFF_FFFF, V on the imaginary part only */
  cmac 0, 2, 0, 21, 21
  xcheck_acc 0, 0x00, 0x00000000, 29
  xcheck_acc 1, 0x01, 0x00000000, 31
  check_znv 0, 0, 0, 33, 1, 1
  cmac 1, 2, 0, 21, 21
  check_znv 1, 0, 0, 34, 0, 1
  check_znv 0, 0, 1, 35, 1, 1
  xcheck_acc 1, 0x00, 0x7fffffff, 36
  /* (-1 - i) conj(-1 - i) = 2: CMULJ re = 2^32, im = 0; CMULJS re clamps (V), im = 0 */
  cmac 0, 5, 2, 21, 21
  xcheck_acc 2, 0x01, 0x00000000, 38
  xcheck_acc 3, 0x00, 0x00000000, 40
  cmac 1, 5, 2, 21, 21
  check_znv 0, 0, 1, 42, 2, 1
  check_znv 1, 0, 0, 43, 3, 1
  /* x = -1 - i, y = -1 + (1 - 2^-15)i: rr = 2^31, ii = ri = -2^31 + 2^16, ir = 2^31;
   * CMUL: re = rr - ii = 2^32 - 2^16 = 0x00_FFFF_0000, im = ri + ir = 2^16;
   * CMULJ: re = rr + ii = 2^16, im = ir - ri = 0x00_FFFF_0000 */
  cmac 0, 2, 0, 21, 22
  xcheck_acc 0, 0x00, 0xffff0000, 44
  xcheck_acc 1, 0x00, 0x00010000, 46
  cmac 0, 5, 0, 21, 22
  xcheck_acc 0, 0x00, 0x00010000, 48
  xcheck_acc 1, 0x00, 0xffff0000, 50
  /* exact rule on each part: a0 = 0, a1 = 2^39 - 1; CMAC of (-1 - i)^2 adds (0, 2^32):
   * a0 = 0 (Z, V = 0), a1: E = 2^39 + 2^32 - 1 overflows, stored 0x80_FFFF_FFFF, N, V */
  acc_clr 0
  xset_acc 1, 0xffffffff, 0x7f
  cmac 0, 0, 0, 21, 21
  check_znv 1, 0, 0, 52, 0, 1
  check_znv 0, 1, 1, 53, 1, 1
  xcheck_acc 1, 0x80, 0xffffffff, 54
  /* saturating on the exact sums: a2 = 2^31 - 1, a3 = -2^31; CMACJS of (-1 - i) conj(-1 - i)
   * adds (2^32, 0): a2 clamps (V), a3 stays -2^31 (N, V = 0) */
  xset_acc 2, 0x7fffffff, 0x00
  xset_acc 3, 0x80000000, 0xff
  cmac 1, 3, 2, 21, 21
  check_znv 0, 0, 1, 56, 2, 1
  check_znv 0, 1, 0, 57, 3, 1
  xcheck_acc 2, 0x00, 0x7fffffff, 58
  xcheck_acc 3, 0xff, 0x80000000, 60
  /* CMSUS: a2 = 0x7FFF_FFFF - (rr - ii of x y) = 0x7FFF_FFFF - 0x3800_0000 = 0x47FF_FFFF;
   * a3 = -2^31 - 0x0800_0000 clamps to -2^31, V */
  cmac 1, 1, 2, 18, 19
  xcheck_acc 2, 0x00, 0x47ffffff, 62
  check_znv 0, 0, 0, 64, 2, 1
  check_znv 0, 1, 1, 65, 3, 1
  /* CMSUJS: a2 - 0x2800_0000 = 0x1FFF_FFFF; a3 - 0x2800_0000 clamps again */
  cmac 1, 4, 2, 18, 19
  xcheck_acc 2, 0x00, 0x1fffffff, 66
  xcheck_acc 3, 0xff, 0x80000000, 68
  csrr t1, OD_CSR_DSPSTAT
  check t1, 1, 70

  /* ---- predication: flag register a[k] (the real part) */
  acc_clr 0                  /* a0: Z = 1 */
  li t0, 7
  acc_wlo 1, 5               /* a1 = 7: Z = 0 */
  cmac 0, 0, 0, 18, 19, 12   /* !Z of a0: off */
  xcheck_acc 0, 0x00, 0x00000000, 71
  xcheck_acc 1, 0x00, 0x00000007, 73
  cmac 0, 0, 0, 18, 19, 9    /* Z of a0: executes, (0x3800_0000, 0x0800_0007) */
  xcheck_acc 0, 0x00, 0x38000000, 75
  xcheck_acc 1, 0x00, 0x08000007, 77
  od_flop 5, 0, 0, 0         /* FCLR f0 */
  cmac 1, 2, 0, 21, 21, 1    /* CMULS under f0: off, flags kept */
  xcheck_acc 1, 0x00, 0x08000007, 79
  check_znv 0, 0, 0, 81, 1, 1

  /* ---- CMULR.HQ, CMULRJ.HQ: undoubled Q30 parts rounded half up to Q15 and clamped */
  /* x y: re = 0x4000 x 0x6000 - 0x2000 x -0x2000 = 0x1C00_0000 -> 0x3800, im = 0x4000 x
   * -0x2000 + 0x2000 x 0x6000 = 0x0400_0000 -> 0x0800 */
  cmulr_hq 10, 18, 19
  check a0, 0x08003800, 82
  /* x conj(y): re = 0x1800_0000 + -0x0400_0000 = 0x1400_0000 -> 0x2800, im = 0x2000 x 0x6000
   * - 0x4000 x -0x2000 = 0x1400_0000 -> 0x2800 */
  cmulr_hq 10, 18, 19, 1
  check a0, 0x28002800, 83
  check_znv 0, 0, 0, 84
  /* ties: x = 2^-15 (s7 = 1); y = 0.5 (0x4000): re = 2^14 -> 1 (half up); y = -0.5
   * (0xC000): re = -2^14 -> 0; y = 0.5i (0x4000_0000): CMULR im = 2^14 -> 1, CMULRJ
   * im = -2^14 -> 0 */
  li s7, 0x00000001
  li s8, 0x00004000
  cmulr_hq 10, 23, 24
  check a0, 0x00000001, 85
  li s8, 0x0000c000
  cmulr_hq 10, 23, 24
  check a0, 0x00000000, 86
  li s8, 0x40000000
  cmulr_hq 10, 23, 24
  check a0, 0x00010000, 87
  cmulr_hq 10, 23, 24, 1
  check a0, 0x00000000, 88
  check_znv 1, 0, 0, 89
  /* (-1 - i)^2 = 2i: im = 2^31 -> 2^16 clamps to 0x7FFF, V; CMULRJ: re = 2^31 clamps */
  cmulr_hq 10, 21, 21
  check a0, 0x7fff0000, 90
  check_znv 0, 0, 1, 91
  cmulr_hq 10, 21, 21, 1
  check a0, 0x00007fff, 92
  /* (-1 - i)(1 - 2^-15)(1 + i) (s9 = 0x7FFF_7FFF): re = 0, im = -2^31 + 2^16 -> -65534
   * clamps to -0x8000: 0x8000_0000, V */
  li s9, 0x7fff7fff
  cmulr_hq 10, 21, 25
  check a0, 0x80000000, 93
  check_znv 0, 1, 1, 94
  /* dependent at d = 1, and a false predicate (f0 clear) */
  cmulr_hq 10, 18, 19
  addi a1, a0, 1
  check a1, 0x08003801, 95
  li a0, 0x5555
  cmulr_hq 10, 21, 21, 0, 1
  check a0, 0x5555, 96
  check_znv 0, 0, 0, 97

  /* ---- reserved: rd[0] = 1, sub 6 and 7, xop 1 with funct3 100 (also predicated off) */
  illegal_xr 0x0B, 0, 0, (4 * XOP_CPLX + 1), 18, 19, 0, 140  /* CMAC.HQ into a1 */
  illegal_xr 0x0B, 1, 2, (4 * XOP_CPLX + 3), 18, 19, 1, 141  /* CMULS.HQ into a3, predicate false */
  illegal_xr 0x0B, 0, 6, (4 * XOP_CPLX), 18, 19, 0, 142
  illegal_xr 0x0B, 1, 7, (4 * XOP_CPLX + 2), 18, 19, 0, 143
  illegal_xr 0x0B, 4, 0, (4 * XOP_CPLX), 18, 19, 0, 144
xtest_end
