/* Predication on the per-register dynamic flags (DSP-extension chapter, sections
 * "Predication" and "Branch file"): every register write sets the Z, N and V flags of its
 * own register, and a dynamic predicate tests the flags of the instruction's flag register
 * (its destination; x[rs1-field] for the forms without one, x0 where that field must be zero).
 *   1. a base-ISA result (SUB, LI, a load) tested by a later predicated instruction with other
 *      instructions between, extension instructions and a MAC among them; each of PRED_Z,
 *      PRED_N, PRED_V, PRED_NZ, PRED_NN, PRED_NV true and false;
 *   2. V of an integer register: set by ADDS.W, MULHR.WQ and a saturating ACC.EXT.H, cleared by
 *      a base-ISA write, a load and a CSR read of the same register, kept by writes of others,
 *      read and written through DSPXV (a write changes V only; bit 0 reads 0);
 *   3. x0: Z = 1, N = 0, V = 0 whatever DSPXV is written with, for FGET and as the flag
 *      register of PSW;
 *   4. FGET of integer-register and accumulator flags into static flags and a predicate on
 *      them;
 *   5. accumulator flags: ACC.CLR sets Z, MAC2S.H under PRED_NV stops accumulating once it has
 *      saturated, N from MSU2.H, a GPR write leaves them, DSPFLAGS holds them in bits
 *      [10+3k:8+3k] and a DSPFLAGS write sets them apart from the value, [31:20] read 0;
 *   6. flags at distance 1 from a load, a MUL, an ACC.EXT and a MAC (the predicate waits as an
 *      operand would), and the X destination of PLXY as a flag register;
 *   7. a predicated-off instruction writes no flag; PGET of each pointer field, its flags
 *      those of the value.
 * Expected values follow the specification's rules. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define CSR_DSPXV 0x802
#define PZ 9
#define PN 10
#define PV 11
#define PNZ 12
#define PNN 13
#define PNV 14
#define X_A1 11
#define X_A2 12
#define X_A3 13
#define X_A4 14
#define X_A5 15
#define X_A6 16
#define X_A7 17
#define X_S2 18
#define X_S3 19

/* FGET: f[fd] = flag sub (0 Z, 1 N, 2 V) of x[src]; sub 3..5 of accumulator a[src] */
.macro pr_fget sub, fd, src, p=0
  od_xr 0x5B, 3, \sub, \fd, \src, 0, \p
.endm

/* Fails with code unless static flag fd is v (scratch t5) */
.macro check_sflag fd, v, code
  csrr t5, OD_CSR_DSPFLAGS
  srli t5, t5, \fd
  andi t5, t5, 1
  check t5, \v, \code
.endm

/* Fails with code unless the flags (Z, N, V) of accumulator k are z, n, v (scratch t5) */
.macro check_aflags k, z, n, v, code
  csrr t5, OD_CSR_DSPFLAGS
  srli t5, t5, 8 + 3 * (\k)
  andi t5, t5, 7
  check t5, ((\v << 2) | (\n << 1) | \z), \code
.endm

  .section .data
  .balign 8
xwords:
  .word 0, 0x80000001, 17, 0
  .section .ydata, "aw"
  .balign 8
ywords:
  .word 0x7fffffff, 0, 0, 0

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPFLAGS, zero
  csrw OD_CSR_DSPSTAT, zero
  csrw CSR_DSPXV, zero

  /* 1. Z of a base-ISA result, six instructions between, a MAC and SIMD among them */
  li a1, 5
  li a2, 5
  sub a3, a1, a2               /* a3 = 0: Z(a3) = 1 */
  addi a4, a1, 1
  od_simd 0, 0, X_A4, X_A1, X_A2   /* ADD.H a4 = 10: Z(a4) = 0 */
  mac2_h 0, X_A1, X_A2
  cmp 0, 0, X_A1, X_A2
  addi a5, zero, -3
  od_simd 0, 0, X_A3, X_A1, X_A4, PZ   /* executes: a3 = 5 + 10 */
  check a3, 15, 1
  od_simd 0, 0, X_A3, X_A1, X_A1, PZ   /* Z(a3) = 0 now: not executed */
  check a3, 15, 2
  od_simd 0, 0, X_A3, X_A1, X_A1, PNZ  /* executes: a3 = 10 */
  check a3, 10, 3
  /* a load of 0 sets Z; a second flag register (a4) between is not looked at */
  la s2, xwords
  lw a3, 0(s2)
  li a4, 0
  nop
  od_simd 0, 0, X_A3, X_A1, X_A2, PNZ  /* Z(a3) = 1: not executed */
  check a3, 0, 4
  od_simd 0, 0, X_A4, X_A1, X_A2, PZ   /* Z(a4) = 1: a4 = 10 */
  check a4, 10, 5

  /* N: SUB.H a3, x0, a3 under PRED_N negates both lanes of a negative a3 */
  li a3, -7                    /* 0xFFFF_FFF9 */
  addi a4, a1, -10             /* -5, N(a4) = 1 */
  li a5, 9
  od_simd 0, 1, X_A3, 0, X_A3, PN      /* executes: {1, 7} */
  li t3, 0x00010007
  check_eq a3, t3, 6
  od_simd 0, 1, X_A3, 0, X_A3, PN      /* N(a3) = 0: not executed */
  check_eq a3, t3, 7
  od_simd 0, 1, X_A5, 0, X_A5, PNN     /* N(a5) = 0: executes, a5 = {0, -9} -> 0xFFFF_FFF7 */
  li t3, 0x0000fff7
  check_eq a5, t3, 8
  od_simd 0, 1, X_A4, 0, X_A4, PNN     /* N(a4) = 1: not executed */
  check a4, -5, 9

  /* 2. V: ADDS.W saturates a3; other registers written meanwhile, base and extension */
  li a1, 0x7fffffff
  li a2, 1
  od_simd 4, 0, X_A3, X_A1, X_A2       /* ADDS.W: a3 = 0x7fffffff, V(a3) = 1 */
  li a4, 3
  od_simd 4, 0, X_A5, X_A4, X_A4       /* ADDS.W a5 = 6, no saturation: V(a5) = 0 */
  mul a6, a4, a4
  od_simd 4, 1, X_A3, X_A3, X_A2, PV   /* SUBS.W under PRED_V: a3 = 0x7ffffffe, V = 0 */
  li t3, 0x7ffffffe
  check_eq a3, t3, 10
  od_simd 4, 1, X_A3, X_A3, X_A2, PV   /* V(a3) = 0: not executed */
  check_eq a3, t3, 11
  od_simd 4, 1, X_A3, X_A3, X_A2, PNV  /* executes */
  li t3, 0x7ffffffd
  check_eq a3, t3, 12
  od_simd 4, 1, X_A5, X_A5, X_A2, PV   /* V(a5) = 0: not executed */
  check a5, 6, 13
  csrr t3, OD_CSR_DSPSTAT
  check t3, 1, 14                      /* SV from the first ADDS.W */
  /* a base-ISA write clears V of its register only */
  od_simd 4, 0, X_A3, X_A1, X_A2       /* V(a3) = 1 */
  od_simd 4, 0, X_A4, X_A1, X_A1       /* V(a4) = 1 */
  csrr t3, CSR_DSPXV
  li t4, (1 << X_A3) | (1 << X_A4)
  check_eq t3, t4, 15
  addi a3, a3, 0                       /* V(a3) = 0, V(a4) stays */
  csrr t3, CSR_DSPXV
  li t4, (1 << X_A4)
  check_eq t3, t4, 16
  pr_fget 2, 1, X_A3                   /* f1 = V(a3) = 0 */
  pr_fget 2, 2, X_A4                   /* f2 = V(a4) = 1 */
  check_sflag 1, 0, 17
  check_sflag 2, 1, 18
  /* a load and a CSR read clear V */
  lw a4, 8(s2)
  pr_fget 2, 2, X_A4
  check_sflag 2, 0, 19
  od_simd 4, 0, X_A4, X_A1, X_A1
  csrr a4, OD_CSR_DSPSTAT
  pr_fget 2, 2, X_A4
  check_sflag 2, 0, 20
  /* MULHR.WQ of (-1) x (-1) and a saturating ACC.EXT.H set V */
  li a5, 0x80000000
  mulhr_wq X_A6, X_A5, X_A5
  pr_fget 2, 3, X_A6
  check_sflag 3, 1, 21
  li t3, 0x7fffffff
  check_eq a6, t3, 22
  acc_wlo 1, X_A1
  acc_ext X_A7, 1, 0, 0, 1, 1          /* 0x7fffffff to 16 bits, saturated: V(a7) = 1 */
  pr_fget 2, 4, X_A7
  check_sflag 4, 1, 23
  check a7, 0x7fff, 24
  acc_ext X_A7, 1, 16, 0, 1, 1         /* 0x7fff: no clamp, V(a7) = 0 */
  pr_fget 2, 4, X_A7
  check_sflag 4, 0, 25
  /* DSPXV: a write sets V only; Z and N keep following the value; bit 0 reads 0 */
  li a3, 0
  li a4, -1
  li t3, (1 << X_A3) | (1 << X_A4) | 1
  csrw CSR_DSPXV, t3
  csrr t4, CSR_DSPXV
  li t3, (1 << X_A3) | (1 << X_A4)
  check_eq t4, t3, 26
  pr_fget 0, 1, X_A3                   /* Z(a3) = 1 */
  pr_fget 1, 2, X_A4                   /* N(a4) = 1 */
  pr_fget 2, 3, X_A3                   /* V(a3) = 1 */
  check_sflag 1, 1, 27
  check_sflag 2, 1, 28
  check_sflag 3, 1, 29
  od_simd 0, 0, X_A3, X_A2, X_A2, PV   /* executes: a3 = {0, 2} */
  check a3, 2, 30

  /* 3. x0: Z = 1, N = 0, V = 0 with every DSPXV bit written 1 */
  li t3, -1
  csrw CSR_DSPXV, t3
  pr_fget 0, 5, 0
  pr_fget 1, 6, 0
  pr_fget 2, 7, 0
  check_sflag 5, 1, 31
  check_sflag 6, 0, 32
  check_sflag 7, 0, 33
  csrw CSR_DSPXV, zero
  /* PSW: its flag register is x0 (its rs1-field must be zero) */
  la t3, xwords + 12
  pset 1, 28
  li t4, 0x55
  psw 1, 29, 0, PZ                     /* executes */
  lw a3, 12(s2)
  check a3, 0x55, 34
  li t4, 0x66
  psw 1, 29, 0, PNZ                    /* never executes */
  lw a3, 12(s2)
  check a3, 0x55, 35

  /* 4. FGET into a static flag, a predicate on the static flag */
  li a3, -2
  pr_fget 1, 4, X_A3                   /* f4 = N(a3) = 1 */
  od_simd 0, 0, X_A5, X_A2, X_A2, 5    /* PRED_F4: a5 = 2 */
  check a5, 2, 36
  pr_fget 0, 4, X_A3                   /* f4 = Z(a3) = 0 */
  od_simd 0, 0, X_A5, X_A1, X_A2, 5    /* not executed */
  check a5, 2, 37
  /* FGET itself predicated: its flag register is the register it reads */
  pr_fget 0, 4, X_A3, PN               /* N(a3) = 1: executes, f4 = Z(a3) = 0 */
  check_sflag 4, 0, 38
  li t3, 0x10
  csrw OD_CSR_DSPFLAGS, t3             /* f4 = 1 */
  pr_fget 0, 4, X_A3, PNN              /* not executed: f4 stays 1 */
  check_sflag 4, 1, 39

  /* 5. accumulator flags */
  csrw OD_CSR_DSPFLAGS, zero
  acc_clr 2                            /* Z(a2) = 1 */
  check_aflags 2, 1, 0, 0, 40
  li a1, 0x00030002
  li a2, 0x00050004
  mac2_h 2, X_A1, X_A2, PZ             /* executes: acc2 = 23 */
  mac2_h 2, X_A1, X_A2, PZ             /* Z(a2) = 0: not executed */
  acc_ext X_A3, 2, 0
  check a3, 23, 41
  check_aflags 2, 0, 0, 0, 42
  /* a GPR write (ACC.EXT into a3 above, and the LI) leaves the accumulator's flags */
  li a3, 0
  check_aflags 2, 0, 0, 0, 43
  /* MAC2S.H under PRED_NV of a1 accumulates until it saturates, then stops */
  li a1, 0x7fff7fff
  li t3, 0x40000000
  acc_wlo 1, 28
  od_mac 1, 0, 1, X_A1, X_A1, PNV      /* 2^30 + 2 * 0x3fff0001: clamps, V(a1) = 1 */
  check_aflags 1, 0, 0, 1, 44
  od_mac 1, 1, 1, X_A1, X_A1, PNV      /* MSU2S.H: not executed */
  od_mac 1, 1, 1, X_A1, X_A1, PNV
  acc_ext X_A4, 1, 0
  li t3, 0x7fffffff
  check_eq a4, t3, 45
  od_mac 1, 1, 1, X_A1, X_A1, PV       /* executes on V(a1) = 1: acc1 = 2^31 - 1 - 0x7ffe0002 */
  acc_ext X_A4, 1, 0
  li t3, 0x0001fffd
  check_eq a4, t3, 46
  check_aflags 1, 0, 0, 0, 47
  /* N of an accumulator from MSU2.H, FGET of accumulator flags */
  acc_clr 3
  li a1, 0x00000001
  od_mac 0, 1, 3, X_A1, X_A1           /* acc3 = -1: N(a3) = 1 */
  check_aflags 3, 0, 1, 0, 48
  pr_fget 4, 0, 3                      /* FGET.N f0, a3 */
  pr_fget 3, 1, 3                      /* FGET.Z f1, a3 */
  pr_fget 5, 2, 1                      /* FGET.V f2, a1 */
  check_sflag 0, 1, 49
  check_sflag 1, 0, 50
  check_sflag 2, 0, 51
  /* DSPFLAGS sets an accumulator's flags apart from its value; [31:20] read 0 */
  li t3, 0xfff00000 | (1 << 8)         /* Z(a0) = 1 while acc0 holds 25 */
  csrw OD_CSR_DSPFLAGS, t3
  csrr t4, OD_CSR_DSPFLAGS
  check t4, (1 << 8), 52
  li a1, 0x00010001
  mac2_h 0, X_A1, X_A1, PZ             /* executes: acc0 = 25 + 2 */
  acc_ext X_A4, 0, 0
  check a4, 27, 53
  check_aflags 0, 0, 0, 0, 54

  /* 6. flags at distance 1: load, MUL, ACC.EXT, MAC; PLXY's X destination */
  lw a3, 0(s2)                         /* 0 */
  od_simd 0, 0, X_A3, X_A1, X_A1, PZ   /* executes: a3 = {1, 1} */
  check a3, 0x00020002, 55
  li a4, 0x10000
  mul a5, a4, a4                       /* 2^32 wraps to 0 */
  od_simd 0, 0, X_A5, X_A1, X_A1, PNZ  /* not executed */
  check a5, 0, 56
  acc_ext X_A6, 3, 0                   /* -1 */
  od_simd 0, 1, X_A6, 0, X_A6, PN      /* executes: a6 = {1, 1} */
  check a6, 0x00010001, 57
  acc_clr 0
  mac2_h 0, X_A1, X_A1                 /* 2: Z(a0) = 0 */
  mac2_h 0, X_A1, X_A1, PZ             /* not executed */
  acc_ext X_A4, 0, 0
  check a4, 2, 58
  la t3, xwords + 4
  la t4, ywords
  pset 0, 28
  pset 4, 29
  li a3, 0
  li a4, 0
  plxy X_A3, X_A4, 0, 0, 0             /* a3 = 0x80000001, a4 = 0x7fffffff */
  od_simd 0, 0, X_A3, X_A1, X_A1, PN   /* N(a3) = 1: executes */
  check a3, 0x00020002, 59
  plxy X_A3, X_A4, 0, 0, 0
  od_simd 4, 0, X_A5, X_A4, X_A4       /* ADDS.W of the Y data saturates: V(a5) = 1 */
  pr_fget 2, 3, X_A4                   /* V(a4) = 0 after the load */
  check_sflag 3, 0, 60

  /* 7. a predicated-off instruction writes no flag */
  li a3, 5
  li a1, 0x7fffffff
  od_simd 4, 0, X_A3, X_A1, X_A1, PZ   /* Z(a3) = 0: not executed, no V */
  pr_fget 2, 3, X_A3
  check_sflag 3, 0, 61
  check a3, 5, 62
  /* PGET of every field of p2: p, m, b, l, mode */
  li t3, 0x80100040
  pset 2, 28
  li t3, -8
  mset 2, 28
  li t3, 0x80100000
  bset 2, 28
  li t3, 0x40
  lset 2, 28
  li t3, 1
  pmode 2, 28
  od_xr 0x7B, 5, 5, X_A3, 2, 0
  li t3, 0x80100040
  check_eq a3, t3, 63
  od_xr 0x7B, 5, 5, X_A3, 2, 1         /* m = -8: N(a3) = 1 */
  check a3, -8, 64
  pr_fget 1, 5, X_A3
  check_sflag 5, 1, 65
  od_xr 0x7B, 5, 5, X_A3, 2, 2
  li t3, 0x80100000
  check_eq a3, t3, 66
  od_xr 0x7B, 5, 5, X_A3, 2, 3
  check a3, 0x40, 67
  od_xr 0x7B, 5, 5, X_A3, 2, 4
  check a3, 1, 68
  .option pop
  pass
