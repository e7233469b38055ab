/* MAC unit (custom-0), Q31 fractional mode and the added accumulator forms: Q31 x Q15
 * multiply-accumulate with each rounding (exactly one half, positive and negative, both
 * halves of rs2), Q31 x Q31 MACWW.Q, MSUWW.Q, MULWW.Q, the fractional (-1) x (-1) held in the
 * guard bits and clamped by the saturating forms, saturation at both limits, MULHR.WQ and
 * MULHRC.WQ, ACC.RND, ACC.EXT.P, DOT4.BUU, DOT2.HBL, DOT2.HBH and SADA.BU, the dynamic flags
 * each writes, and predication on a false flag. Expected values follow the specification's
 * custom-0 table and section "Q31 fractional mode"; the scoreboard compares every result with
 * the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

/* accumulator acc = {hi[7:0], lo} (scratch t0) */
.macro set_acc acc, lo, hi
  li t0, \lo
  acc_wlo \acc, 5
  li t0, \hi
  acc_whi \acc, 5
.endm
/* a0 = low 32 bits of accumulator acc; fails with code unless it is val */
.macro check_acc acc, val, code
  acc_ext 10, \acc, 0
  check a0, \val, \code
.endm
/* a0 = bits [39:8] of accumulator acc; fails with code unless it is val */
.macro check_acc_hi acc, val, code
  acc_ext 10, \acc, 8
  check a0, \val, \code
.endm

/* a1 = 0, then one Q31 x Q15 form (funct3 100, sub) of a3 and a4; fails with code unless
 * a1 = expect */
.macro q15_case sub, expect, code
  acc_clr 1
  od_mac 4, \sub, 1, 13, 14
  check_acc 1, \expect, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPSTAT, zero
  /* ---- Q31 x Q15: funct3 100 (sub 0 MACWL, 1 MACWH, 2 MSUWL, 3 MSUWH, 4/5 MACRW, 6/7 MACCW) */
  li a1, 0x40000000          /* 0.5 */
  li a2, 0x00020001          /* h1 = 2, h0 = 1: lanes differ */
  acc_clr 0
  od_mac 4, 0, 0, 11, 12     /* MACWL: 0.5 x 2^-15 = 2^15 in Q31 */
  check_acc 0, 0x8000, 1
  od_mac 4, 1, 0, 11, 12     /* MACWH: + 0.5 x 2 x 2^-15 */
  check_znv 0, 0, 0, 3, 0, 1
  check_acc 0, 0x18000, 2
  od_mac 4, 3, 0, 11, 12     /* MSUWH */
  od_mac 4, 2, 0, 11, 12     /* MSUWL: back to 0 */
  check_znv 1, 0, 0, 5, 0, 1
  check_acc 0, 0, 4
  od_mac 4, 2, 0, 11, 12     /* MSUWL below 0 */
  check_znv 0, 1, 0, 7, 0, 1
  check_acc_hi 0, 0xffffff80, 6
  /* exactly one half: rs1 = 0x4000, c = 1, x = 2^14 */
  li a3, 0x00004000
  li a4, 0x00000001
  q15_case 0, 0, 8      /* truncate adds 0 */
  od_mac 4, 4, 1, 13, 14     /* two's complement adds 1 */
  check_acc 1, 1, 9
  od_mac 4, 6, 1, 13, 14     /* convergent adds 0 (q = 0 is even) */
  check_acc 1, 1, 10
  /* 1.5: rs1 = 0xc000: truncate 1, two's complement 2, convergent 2 */
  li a3, 0x0000c000
  q15_case 0, 1, 11
  q15_case 4, 2, 12
  q15_case 6, 2, 13
  /* 2.5 from the high lane (c = rs2.h1 = 1), rs1 = 0x14000: two's complement 3, convergent 2 */
  li a3, 0x00014000
  li a4, 0x00010007
  q15_case 5, 3, 14      /* MACRWH */
  q15_case 7, 2, 15      /* MACCWH */
  /* -0.5 (rs1 = -0x4000, c = 1): truncate -1, two's complement 0 (half up), convergent 0 */
  li a3, 0xffffc000
  li a4, 0x00000001
  q15_case 0, 0xffffffff, 16
  q15_case 4, 0, 17
  q15_case 6, 0, 18
  /* -1.5 (rs1 = -0xc000): truncate -2, two's complement -1, convergent -2 */
  li a3, 0xffff4000
  q15_case 0, 0xfffffffe, 19
  q15_case 4, 0xffffffff, 20
  q15_case 6, 0xfffffffe, 21
  /* (-1) x (-1): rs1 = 0x8000_0000, c = -2^15 gives 2^31, held in the guard bits */
  li a5, 0x80000000
  li a6, 0x12348000          /* h0 = -1.0, h1 other */
  acc_clr 2
  od_mac 4, 0, 2, 15, 16
  check_znv 0, 0, 0, 24, 2, 1
  check_acc 2, 0x80000000, 22
  check_acc_hi 2, 0x00800000, 23
  acc_ext 10, 2, 0, 0, 1     /* saturating extract: 2^31 - 1 */
  check a0, 0x7fffffff, 25
  /* saturating forms, funct3 101: MACWLS clamps (-1) x (-1) to 2^31 - 1 */
  csrw OD_CSR_DSPSTAT, zero
  acc_clr 2
  od_mac 5, 0, 2, 15, 16
  check_acc_hi 2, 0x007fffff, 26
  check_acc 2, 0x7fffffff, 27
  acc_clr 3
  od_mac 5, 0, 3, 15, 16
  check_znv 0, 0, 1, 28, 3, 1
  csrr a0, OD_CSR_DSPSTAT
  check a0, 1, 29
  /* MSUWLS at the lower limit: -2^31 - 2^15 clamps to -2^31, N and V */
  set_acc 3, 0x80000000, 0xff
  od_mac 5, 2, 3, 11, 12
  check_znv 0, 1, 1, 30, 3, 1
  check_acc_hi 3, 0xff800000, 31
  check_acc 3, 0x80000000, 32
  /* MACRWHS inside the range: no clamp, V = 0 */
  acc_clr 3
  od_mac 5, 5, 3, 11, 12
  check_znv 0, 0, 0, 33, 3, 1
  check_acc 3, 0x10000, 34
  /* wrapping form past 2^31: 0x7fff_ffff + 2^15 goes into the guard bits */
  set_acc 3, 0x7fffffff, 0x00
  od_mac 4, 0, 3, 11, 12
  check_acc_hi 3, 0x0080007f, 35
  check_acc 3, 0x80007fff, 36

  /* ---- Q31 x Q31: funct3 110 sub 4 MACWW, 5 MSUWW, 6 MULWW; funct3 111 saturating */
  li a1, 0x40000000          /* 0.5 */
  li a2, 0xc0000000          /* -0.5 */
  od_mac 6, 6, 0, 11, 11     /* MULWW: 0.25 */
  check_acc 0, 0x20000000, 40
  od_mac 6, 4, 0, 11, 12     /* MACWW: + (0.5 x -0.5) = 0 */
  check_znv 1, 0, 0, 42, 0, 1
  check_acc 0, 0, 41
  od_mac 6, 5, 0, 11, 11     /* MSUWW: -0.25 */
  check_znv 0, 1, 0, 44, 0, 1
  check_acc_hi 0, 0xffe00000, 43
  od_mac 6, 6, 1, 12, 11     /* MULWW: -0.25 */
  check_acc 1, 0xe0000000, 45
  /* (-1) x (-1) = 2^31 exactly, in the guard bits */
  li a3, 0x80000000
  od_mac 6, 6, 1, 13, 13
  check_znv 0, 0, 0, 47, 1, 1
  check_acc_hi 1, 0x00800000, 46
  /* each partial product truncated on its own: (2^31 - 1)^2 gives 2^31 - 3 */
  li a4, 0x7fffffff
  od_mac 6, 6, 1, 14, 14
  check_acc 1, 0x7ffffffd, 48
  /* the low partial product carries: 0xffff x 0xffff >> 31 = 1 (rs1 = rs2 = 0x0000_ffff) */
  li a5, 0x0000ffff
  od_mac 6, 6, 1, 15, 15
  check_acc 1, 1, 49
  /* mixed halves: 0x0001_8000 x 0x0001_0000: hh = 1, hl = 0, lh = 0x8000 >>> 15 = 1: 3 */
  li a6, 0x00018000
  li a7, 0x00010000
  od_mac 6, 6, 1, 16, 17
  check_acc 1, 3, 50
  /* saturating: MULWWS of (-1) x (-1) clamps to 2^31 - 1 with V */
  od_mac 7, 6, 2, 13, 13
  check_znv 0, 0, 1, 51, 2, 1
  check_acc_hi 2, 0x007fffff, 52
  /* MACWWS at the upper limit, MSUWWS at the lower */
  set_acc 2, 0x7fffffff, 0x00
  od_mac 7, 4, 2, 11, 11
  check_znv 0, 0, 1, 54, 2, 1
  check_acc 2, 0x7fffffff, 53
  set_acc 2, 0x80000000, 0xff
  od_mac 7, 5, 2, 11, 11
  check_znv 0, 1, 1, 56, 2, 1
  check_acc_hi 2, 0xff800000, 55
  od_mac 7, 4, 2, 11, 11     /* -1 + 0.25 inside the range: V = 0 */
  check_znv 0, 1, 0, 57, 2, 1
  check_acc 2, 0xa0000000, 58

  /* ---- MULHR.WQ (two's complement), MULHRC.WQ (convergent) into a GPR */
  li a1, 0x40000000
  li a2, 1
  mulhr_wq 10, 11, 12, 0     /* exactly one half: 1 */
  check a0, 1, 60
  mulhr_wq 10, 11, 12, 1     /* even: 0 */
  check a0, 0, 61
  check_znv 1, 0, 0, 62, 10, 0
  li a2, 3
  mulhr_wq 10, 11, 12, 0     /* 1.5: 2 */
  check a0, 2, 63
  mulhr_wq 10, 11, 12, 1
  check a0, 2, 64
  li a2, 5
  mulhr_wq 10, 11, 12, 0     /* 2.5: 3 */
  check a0, 3, 65
  mulhr_wq 10, 11, 12, 1     /* 2.5: 2 */
  check a0, 2, 66
  li a1, 0xc0000000
  li a2, 1
  mulhr_wq 10, 11, 12, 0     /* -0.5: 0 (half rounds up) */
  check a0, 0, 67
  mulhr_wq 10, 11, 12, 1     /* -0.5: 0 (even) */
  check a0, 0, 68
  li a2, 3
  mulhr_wq 10, 11, 12, 0     /* -1.5: -1 */
  check a0, 0xffffffff, 69
  mulhr_wq 10, 11, 12, 1     /* -1.5: -2 */
  check a0, 0xfffffffe, 70
  check_znv 0, 1, 0, 71, 10, 0
  li a3, 0x80000000
  mulhr_wq 10, 13, 13, 0     /* (-1) x (-1) saturates */
  check a0, 0x7fffffff, 72
  check_znv 0, 0, 1, 73, 10, 0
  mulhr_wq 10, 13, 13, 1
  check a0, 0x7fffffff, 74
  li a4, 0x7fffffff
  mulhr_wq 10, 13, 14, 0     /* -1 x (1 - 2^-31) = -(2^31 - 1), exact, V = 0 */
  check a0, 0x80000001, 75
  check_znv 0, 1, 0, 76, 10, 0

  /* ---- ACC.RND (funct3 010 sub 6): round in place to a multiple of 2^s, guard bits kept */
  set_acc 0, 0x40008000, 0x00
  acc_rnd 0, 16, 0           /* truncate */
  check_acc 0, 0x40000000, 80
  set_acc 0, 0x40008000, 0x00
  acc_rnd 0, 16, 1           /* two's complement: half up */
  check_acc 0, 0x40010000, 81
  set_acc 0, 0x40008000, 0x00
  acc_rnd 0, 16, 2           /* convergent: bit 16 is 0, no increment */
  check_acc 0, 0x40000000, 82
  set_acc 0, 0x40018000, 0x00
  acc_rnd 0, 16, 2           /* convergent: bit 16 is 1, to 0x4002 */
  check_acc 0, 0x40020000, 83
  set_acc 0, 0xffff8000, 0xff   /* -0.5 x 2^16 */
  acc_rnd 0, 16, 1           /* two's complement: 0 */
  check_znv 1, 0, 0, 85, 0, 1
  check_acc 0, 0, 84
  set_acc 0, 0xffff8000, 0xff
  acc_rnd 0, 16, 2           /* convergent: 0 */
  check_acc 0, 0, 86
  set_acc 0, 0xffff8000, 0xff
  acc_rnd 0, 16, 0           /* truncate: -2^16 */
  check_znv 0, 1, 0, 88, 0, 1
  check_acc 0, 0xffff0000, 87
  set_acc 1, 0x34568000, 0x12   /* guard bits kept */
  acc_rnd 1, 16, 1
  check_acc_hi 1, 0x12345700, 89
  acc_rnd 1, 0, 1            /* s = 0: unchanged */
  check_acc_hi 1, 0x12345700, 90
  set_acc 1, 0xffff8000, 0x7f   /* wraps at 2^39: V = 0, N = 1 */
  acc_rnd 1, 16, 1
  check_znv 0, 1, 0, 91, 1, 1
  check_acc_hi 1, 0x80000000, 92

  /* ---- ACC.EXT.P (funct3 011 sub 2): {extract16(a[k + 1]), extract16(a[k])} */
  set_acc 0, 0x40008000, 0x00
  set_acc 1, 0x40018000, 0x00
  acc_ext_p 10, 0, 16, 1, 1  /* two's complement: 0x4001, 0x4002 */
  check a0, 0x40024001, 100
  acc_ext_p 10, 0, 16, 2, 1  /* convergent: 0x4000, 0x4002 */
  check a0, 0x40024000, 101
  acc_ext_p 10, 0, 16, 0, 1  /* truncate */
  check a0, 0x40014000, 102
  check_znv 0, 0, 0, 103, 10, 0
  set_acc 2, 0x00000000, 0x01   /* 2.0: lane 0 clamps to 0x7fff */
  set_acc 3, 0x00000000, 0xff   /* -2.0: lane 1 clamps to 0x8000 */
  acc_ext_p 10, 2, 16, 1, 1
  check a0, 0x80007fff, 104
  check_znv 0, 1, 1, 105, 10, 0
  acc_ext_p 10, 2, 16, 0, 0  /* no saturation: low 16 bits of each, 0 */
  check a0, 0, 106
  check_znv 1, 0, 0, 107, 10, 0
  set_acc 3, 0x12345678, 0x00   /* only lane 1 in range */
  acc_ext_p 10, 2, 16, 0, 1
  check a0, 0x12347fff, 108
  check_znv 0, 0, 1, 109, 10, 0

  /* ---- dot products and SAD (funct3 110 sub 0..3), saturating at funct3 111 */
  li a1, 0x04030201
  li a2, 0x80ff0102          /* u8 x u8: 1*2 + 2*1 + 3*255 + 4*128 = 1281 */
  acc_clr 0
  od_mac 6, 0, 0, 11, 12     /* DOT4.BUU */
  check_acc 0, 1281, 110
  li a3, 0xffffffff
  od_mac 6, 0, 0, 13, 13     /* + 4 * 255 * 255 */
  check_acc 0, 261381, 111
  set_acc 1, 0x7fffffff, 0x00
  od_mac 7, 0, 1, 13, 13     /* DOT4S.BUU at the upper limit */
  check_znv 0, 0, 1, 113, 1, 1
  check_acc 1, 0x7fffffff, 112
  li a4, 0x80007fff          /* h1 = -32768, h0 = 32767 */
  li a5, 0x010280ff          /* b3 = 1, b2 = 2, b1 = -128, b0 = -1 */
  acc_clr 2
  od_mac 6, 1, 2, 14, 15     /* DOT2.HBL: 32767 * -1 + -32768 * -128 = 4161537 */
  check_acc 2, 4161537, 114
  acc_clr 2
  od_mac 6, 2, 2, 14, 15     /* DOT2.HBH: 32767 * 2 + -32768 * 1 = 32766 */
  check_acc 2, 32766, 115
  li a6, 0x7fff7fff
  li a7, 0x00008080          /* b1 = b0 = -128 */
  set_acc 2, 0x80000000, 0xff
  od_mac 7, 1, 2, 16, 17     /* DOT2S.HBL at the lower limit */
  check_znv 0, 1, 1, 117, 2, 1
  check_acc_hi 2, 0xff800000, 116
  li a1, 0x00ff1080
  li a2, 0xff001090          /* |0x80 - 0x90| + 0 + 255 + 255 = 526 */
  li t1, 100
  acc_wlo 3, 6
  od_mac 6, 3, 3, 11, 12     /* SADA.BU */
  check_znv 0, 0, 0, 119, 3, 1
  check_acc 3, 626, 118
  set_acc 3, 0x7fffff00, 0x00
  od_mac 7, 3, 3, 11, 12     /* SADAS.BU at the upper limit */
  check_znv 0, 0, 1, 121, 3, 1
  check_acc 3, 0x7fffffff, 120

  /* ---- predication: a false static flag leaves the accumulator, GPR and flags unchanged */
  od_flop 5, 0, 0, 0         /* FCLR f0 */
  od_flop 4, 1, 0, 0         /* FSET f1 */
  li a1, 0x80000000
  li a2, 0x00008000
  acc_clr 0                  /* Z = 1, N = 0, V = 0 */
  od_mac 5, 0, 0, 11, 12, 1  /* MACWLS under f0: off */
  od_mac 7, 6, 0, 11, 11, 1  /* MULWWS under f0: off */
  od_mac 6, 0, 0, 11, 11, 1  /* DOT4.BUU under f0: off */
  acc_rnd 0, 4, 1, 1
  check_znv 1, 0, 0, 130, 0, 1
  li a0, 0x5555
  mulhr_wq 10, 11, 11, 0, 1  /* under f0: off, a0 kept */
  check a0, 0x5555, 131
  acc_ext_p 10, 0, 0, 0, 1, 1
  check a0, 0x5555, 132
  check_znv 1, 0, 0, 133, 0, 1   /* a0's flags still those of ACC.CLR */
  check_znv 0, 0, 0, 139         /* x10's those of the LI */
  check_acc 0, 0, 134
  od_mac 4, 0, 0, 11, 12, 2  /* MACWL under f1: executes, (-1) x (-1) = 2^31 */
  check_acc_hi 0, 0x00800000, 135
  mulhr_wq 10, 11, 11, 0, 2  /* under f1: executes, saturates */
  check a0, 0x7fffffff, 136
  check_znv 0, 0, 1, 137, 10, 0
  mulhr_wq 10, 11, 11, 0, 14 /* under !V: off */
  check a0, 0x7fffffff, 138
  .option pop
  pass
