/* MAC unit (custom-0), the dual-lane MAC into an accumulator pair and the exchanged and
 * difference dual MACs (xop 4), ACC.NORM and ACC.EXTV (funct3 010 sub 7), from the DSP
 * extension chapter, section "Extended custom-0 operations": integer and fractional, wrapping
 * and saturating forms on operands whose four products differ, the exact rule on each
 * accumulator of a pair, a pair read at once by the next custom-0 instruction, the sign-bit
 * count at every kind of value,
 * the variable extraction with right shifts and rounding, left shifts, the bits above
 * rs1[5:0] ignored, saturation and block floating point, each under a false predicate, and
 * the reserved encodings. Expected values are worked out in the comments; the scoreboard
 * compares every retired instruction with the reference model. The chapter specifies these
 * forms as not built in this release, where they decode as illegal. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

xtest_begin
  /* ---- xop 4: x = {h1 3, h0 2} (s2), y = {h1 -5, h0 4} (s3): p0 = 2 x 4 = 8,
   * p1 = 3 x -5 = -15, x0 = h0 x h1' = 2 x -5 = -10, x1 = h1 x h0' = 3 x 4 = 12 */
  li s2, 0x00030002
  li s3, 0xfffb0004
  od_macx 0, 2, XOP_DUAL, 0, 18, 19       /* DMUL.H: a0 = 8, a1 = -15 */
  xcheck_acc 0, 0x00, 0x00000008, 1
  xcheck_acc 1, 0xff, 0xfffffff1, 3
  check_znv 0, 1, 0, 5, 1, 1
  od_macx 0, 0, XOP_DUAL, 0, 18, 19       /* DMAC.H: a0 = 16, a1 = -30 */
  od_macx 0, 0, XOP_DUAL, 0, 18, 19       /* back to back: a0 = 24, a1 = -45 */
  mac2_h 1, 18, 18                 /* reads a1 at once: + 2 x 2 + 3 x 3 = -32 */
  xcheck_acc 0, 0x00, 0x00000018, 6
  xcheck_acc 1, 0xff, 0xffffffe0, 8
  od_macx 0, 1, XOP_DUAL, 0, 18, 19       /* DMSU.H: a0 = 16, a1 = -17 */
  xcheck_acc 0, 0x00, 0x00000010, 10
  xcheck_acc 1, 0xff, 0xffffffef, 12
  acc_clr 2
  od_macx 0, 3, XOP_DUAL, 2, 18, 19       /* MACX2.H: + x0 + x1 = 2 */
  xcheck_acc 2, 0x00, 0x00000002, 14
  od_macx 0, 4, XOP_DUAL, 2, 18, 19       /* MSD2.H: + p0 - p1 = 23: 25 */
  xcheck_acc 2, 0x00, 0x00000019, 16
  od_macx 0, 5, XOP_DUAL, 2, 18, 19       /* MSDX2.H: + x0 - x1 = -22: 3 */
  xcheck_acc 2, 0x00, 0x00000003, 18
  /* fractional forms double each product: DMUL.HQ a2 = 16, a3 = -30; MACX2.HQ on 0: 4;
   * MSD2.HQ + 46: 50; MSDX2.HQ - 44: 6 */
  od_macx 4, 2, XOP_DUAL, 2, 18, 19
  xcheck_acc 2, 0x00, 0x00000010, 20
  xcheck_acc 3, 0xff, 0xffffffe2, 22
  acc_clr 0
  od_macx 4, 3, XOP_DUAL, 0, 18, 19
  xcheck_acc 0, 0x00, 0x00000004, 24
  od_macx 4, 4, XOP_DUAL, 0, 18, 19
  od_macx 4, 5, XOP_DUAL, 0, 18, 19
  xcheck_acc 0, 0x00, 0x00000006, 26
  /* corners: s4 = 0x8000_8000 (-1, -1), s5 = 0x7FFF_8000 */
  li s4, 0x80008000
  li s5, 0x7fff8000
  /* DMACS.HQ from (0, 0) of s4 squared: both products 2^31 clamp to 2^31 - 1, V on both */
  acc_clr 0
  acc_clr 1
  od_macx 5, 0, XOP_DUAL, 0, 20, 20
  check_znv 0, 0, 1, 28, 0, 1
  check_znv 0, 0, 1, 29, 1, 1
  xcheck_acc 1, 0x00, 0x7fffffff, 30
  /* DMAC.HQ from (2^39 - 1, 0): a0 overflows to 0x80_7FFF_FFFF (N, V), a1 = 0x00_8000_0000
   * (V = 0) */
  xset_acc 0, 0xffffffff, 0x7f
  acc_clr 1
  od_macx 4, 0, XOP_DUAL, 0, 20, 20
  check_znv 0, 1, 1, 32, 0, 1
  check_znv 0, 0, 0, 33, 1, 1
  xcheck_acc 0, 0x80, 0x7fffffff, 34
  xcheck_acc 1, 0x00, 0x80000000, 36
  /* s5 x s4: p0 = 2 (-2^15)(-2^15) = 2^31, p1 = 2 (2^15 - 1)(-2^15) = -2^31 + 2^16:
   * MSD2.HQ on 0 adds p0 - p1 = 2^32 - 2^16 = 0x00_FFFF_0000, V = 0; MSD2S.HQ clamps, V */
  acc_clr 2
  od_macx 4, 4, XOP_DUAL, 2, 21, 20
  xcheck_acc 2, 0x00, 0xffff0000, 38
  check_znv 0, 0, 0, 40, 2, 1
  acc_clr 2
  od_macx 5, 4, XOP_DUAL, 2, 21, 20
  xcheck_acc 2, 0x00, 0x7fffffff, 41
  check_znv 0, 0, 1, 43, 2, 1
  /* MACX2S.H (integer) of s4 squared: x0 + x1 = 2^30 + 2^30 = 2^31 clamps */
  acc_clr 3
  od_macx 1, 3, XOP_DUAL, 3, 20, 20
  xcheck_acc 3, 0x00, 0x7fffffff, 44
  check_znv 0, 0, 1, 46, 3, 1
  /* false predicate (FCLR f0, predicate 1): DMAC.H and MSD2.H off */
  od_flop 5, 0, 0, 0
  acc_clr 0
  acc_clr 1
  od_macx 0, 0, XOP_DUAL, 0, 18, 19, 1
  od_macx 0, 4, XOP_DUAL, 1, 18, 19, 1
  xcheck_acc 0, 0x00, 0x00000000, 47
  xcheck_acc 1, 0x00, 0x00000000, 49
  check_znv 1, 0, 0, 51, 1, 1

  /* ---- ACC.NORM: redundant sign bits below bit 39 */
  acc_clr 0
  acc_norm 10, 0                   /* 0: 39 */
  check a0, 39, 77
  li t0, -1
  acc_wlo 0, 5                     /* -1 = 0xFF_FFFF_FFFF: 39 */
  acc_norm 10, 0
  check a0, 39, 78
  li t0, 1
  acc_wlo 0, 5                     /* 1: bits 38..1 are 0: 38 */
  acc_norm 10, 0
  check a0, 38, 79
  li t0, 0x40000000
  acc_wlo 0, 5                     /* 2^30: bits 38..31 are 0: 8 */
  acc_norm 10, 0
  check a0, 8, 80
  li t0, 0xc0000000
  acc_wlo 0, 5                     /* -2^30 = 0xFF_C000_0000: bits 38..30 are 1: 9 */
  acc_norm 10, 0
  check a0, 9, 81
  xset_acc 0, 0xffffffff, 0x7f     /* 2^39 - 1: bit 38 differs: 0, Z */
  acc_norm 10, 0
  check a0, 0, 82
  check_znv 1, 0, 0, 83
  xset_acc 1, 0x00000000, 0x80     /* -2^39: 0 */
  acc_norm 10, 1
  check a0, 0, 84
  /* block floating point: a2 = 2^32, NORM 6 (bits 38..33), ACC.EXTV by 8 - 6 = 2: 2^30 */
  xset_acc 2, 0x00000000, 0x01
  acc_norm 10, 2
  li t1, 8
  sub t1, t1, a0                   /* dependent at d = 1 */
  check t1, 2, 85
  acc_extv 10, 2, 6
  check a0, 0x40000000, 86

  /* ---- ACC.EXTV: s = sext(x[rs1][5:0]); a3 = 0x01_2345_6789 */
  xset_acc 3, 0x23456789, 0x01
  li t1, 8
  acc_extv 10, 3, 6                /* >> 8 truncate: 0x0123_4567 */
  check a0, 0x01234567, 87
  acc_extv 10, 3, 6, 1             /* two's complement: 0x89 >= 0x80 rounds up */
  check a0, 0x01234568, 88
  li t1, 0x148                     /* [5:0] = 8, bits above ignored */
  acc_extv 10, 3, 6
  check a0, 0x01234567, 89
  li t1, 0                         /* rs1-field != 0, value 0: bits [31:0] */
  acc_extv 10, 3, 6
  check a0, 0x23456789, 90
  li t1, -4                        /* << 4: 0x12_3456_7890 wraps to 0x3456_7890 */
  acc_extv 10, 3, 6
  check a0, 0x34567890, 91
  check_znv 0, 0, 0, 92
  acc_extv 10, 3, 6, 0, 1          /* saturating: 0x7FFF_FFFF, V */
  check a0, 0x7fffffff, 93
  check_znv 0, 0, 1, 94
  /* a3 = 2^39 - 1, s = 31, convergent: 255 + (2^31 - 1) / 2^31, above one half: 256 */
  xset_acc 3, 0xffffffff, 0x7f
  li t1, 31
  acc_extv 10, 3, 6, 2
  check a0, 0x100, 95
  /* a3 = 1, s = -32 (0x20): 2^32 wraps to 0 (Z), saturates to 0x7FFF_FFFF */
  li t0, 1
  acc_wlo 3, 5
  li t1, 0x20
  acc_extv 10, 3, 6
  check a0, 0, 96
  check_znv 1, 0, 0, 97
  acc_extv 10, 3, 6, 0, 1
  check a0, 0x7fffffff, 98
  /* a3 = -2^31, s = -1: -2^32 wraps to 0, saturates to 0x8000_0000 (N, V) */
  li t0, 0x80000000
  acc_wlo 3, 5
  li t1, -1
  acc_extv 10, 3, 6
  check a0, 0, 99
  acc_extv 10, 3, 6, 0, 1
  check a0, 0x80000000, 100
  check_znv 0, 1, 1, 101
  /* false predicate (f0 clear): a0 kept */
  li a0, 0x5555
  acc_norm 10, 3, 1
  acc_extv 10, 3, 6, 0, 1, 1
  check a0, 0x5555, 102
  check_znv 0, 0, 0, 103

  /* ---- reserved encodings (also predicated off) */
  illegal_xr 0x0B, 0, 6, (4 * XOP_DUAL), 18, 19, 0, 140  /* xop 4 sub 6 */
  illegal_xr 0x0B, 4, 0, (4 * XOP_DUAL + 1), 18, 19, 0, 141  /* DMAC.HQ into a1 (rd[0] = 1) */
  illegal_xr 0x0B, 6, 0, (4 * XOP_DUAL), 18, 19, 1, 142  /* xop 4 with funct3 110, pred. off */
  illegal_xr 0x0B, 2, 7, 10, 0, 4, 0, 145    /* ACC.NORM with rs2-field[4:2] != 0 */
  illegal_xr 0x0B, 2, 7, 10, 6, 0x18, 1, 146 /* ACC.EXTV rounding 11, predicate false */
xtest_end
