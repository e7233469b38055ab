/* F extension in the pipeline: results consumed at the smallest distance by every kind of
 * consumer, so that each interlock and forwarding path is exercised: FLW to an FP operation
 * (load latency), FLW to FSW, FPU result to FSW data, fused multiply-add chains, FDIV.S and
 * FSQRT.S followed by dependent and independent instructions (the partner of a pair waits
 * with them), back-to-back divides, an FP operation right after a write of frm or fcsr, FP
 * results to integer consumers (ALU, branch, store data), integer results (ALU, load, MUL,
 * DIV) to FP operations, write-after-write between FLW, the FPU and FMV.W.X, and FDIV.S and
 * FSQRT.S on the wrong path of a mispredicted branch that is older than them (cancelled in
 * E1, state left clean for the next divide). Values are exact binary32 arithmetic. */
#include "od_fp_test.h"

  .data
  .balign 8
buf:
  .word 0x40400000, 0x40800000, 0x00000000, 0x00000000   /* 3.0, 4.0 */
  .word 0x0000002a, 0x00000000, 0x00000000, 0x00000000   /* 42 */

  .text
TEST_BEGIN
  .option norvc
  la s0, buf
  fsflags zero
  fsrmi zero, 0
  fset f30, F_ONE
  fset f31, F_TWO

  /* FLW to FP operation at distance 1 and 2, FLW to FSW */
  .balign 8
  flw f1, 0(s0)
  fadd.s f2, f1, f1
  flw f3, 4(s0)
  nop
  fmul.s f4, f3, f1
  flw f5, 0(s0)
  fsw f5, 8(s0)
  fcheck f2, 0x40c00000, 1       /* 6.0 */
  fcheck f4, 0x41400000, 2       /* 12.0 */
  lw a1, 8(s0)
  check a1, 0x40400000, 3
  /* FPU result to FSW data at distance 1, and to the next FPU operation */
  fadd.s f6, f1, f3
  fsw f6, 12(s0)
  fsub.s f7, f6, f1
  fsgnjn.s f8, f7, f7
  lw a1, 12(s0)
  check a1, 0x40e00000, 4        /* 7.0 */
  fcheck f8, 0xc0800000, 5       /* -4.0 */

  /* Fused multiply-add chain: f9 = 2 * f9 + 1, eight times from 1.0: 511.0 */
  fmv.s f9, f30
  .rept 8
  fmadd.s f9, f9, f31, f30
  .endr
  fcheck f9, 0x43ff8000, 10
  /* Chain through the addend */
  fmv.s f10, f30
  .rept 4
  fmadd.s f10, f31, f31, f10
  .endr
  fcheck f10, 0x41880000, 11     /* 17.0 */

  /* FDIV.S followed by a dependent FP operation and by independent integer work */
  fset f11, 0x40c00000           /* 6.0 */
  li a2, 0
  .balign 8
  fdiv.s f12, f11, f3            /* 1.5 */
  addi a2, a2, 1                 /* pairs with the divide and waits with it */
  addi a2, a2, 2
  fadd.s f13, f12, f12           /* dependent: 3.0 */
  addi a2, a2, 3
  fcheck f12, 0x3fc00000, 20
  fcheck f13, 0x40400000, 21
  check a2, 6, 22
  /* The divide as the younger of a pair */
  .balign 8
  addi a2, a2, 10
  fdiv.s f14, f3, f31            /* 2.0 */
  fmul.s f15, f14, f14           /* 4.0 */
  check a2, 16, 23
  fcheck f15, 0x40800000, 24
  /* FSQRT.S to a dependent sign injection and an FP to integer move */
  fsqrt.s f16, f3                /* 2.0 */
  fsgnjn.s f17, f16, f16
  fmv.x.w a3, f17
  check a3, 0xc0000000, 25
  /* Back-to-back independent divides, then a consumer of both */
  fdiv.s f18, f11, f31           /* 3.0 */
  fsqrt.s f19, f3                /* 2.0 */
  fmul.s f20, f18, f19           /* 6.0 */
  fcheck f20, 0x40c00000, 26
  /* Integer divide and FP divide back to back, both ways */
  li a4, 100
  li a5, 7
  div a6, a4, a5
  fdiv.s f21, f11, f3
  rem a7, a4, a5
  fcvt.s.w f22, a6
  fadd.s f22, f22, f21           /* 14 + 2 */
  fcvt.w.s a1, f22
  add a1, a1, a7                 /* 16 + 2 */
  check a1, 18, 27

  /* Rounding mode written right before a dynamic-mode operation */
  fset f23, 0x33800000           /* 2^-24 */
  fsrmi 3
  fadd.s f24, f30, f23, dyn
  csrwi frm, 0
  fadd.s f25, f30, f23, dyn
  li a1, (2 << 5)
  csrw fcsr, a1
  fadd.s f26, f30, f23, dyn
  fsub.s f27, f30, f30, dyn
  fcheck f24, 0x3f800001, 30
  fcheck f25, 0x3f800000, 31
  fcheck f26, 0x3f800000, 32
  fcheck f27, F_NZERO, 33
  fsrmi 4
  fadd.s f24, f30, f23, dyn
  fcheck f24, 0x3f800001, 34
  fsrmi 0
  /* fflags written right before an operation that raises a flag, and read right after one */
  fset f28, F_PZERO
  csrwi fflags, FL_UF
  fdiv.s f24, f30, f28
  frflags a1
  check a1, (FL_UF | FL_DZ), 35
  csrw fflags, zero
  fadd.s f24, f30, f23
  frflags a1
  check a1, FL_NX, 36
  fsflags zero

  /* FP results to integer consumers at distance 1 */
  fset f1, 0x40400000            /* 3.0 */
  fcvt.w.s a1, f1
  addi a2, a1, 1
  check a2, 4, 40
  feq.s a3, f1, f1
  bnez a3, 1f
  fail 41
1:
  flt.s a3, f1, f30
  beqz a3, 1f
  fail 42
1:
  fmv.x.w a4, f1
  sw a4, 16(s0)
  lw a5, 16(s0)
  check a5, 0x40400000, 43
  fclass.s a4, f1
  andi a4, a4, 0x40
  check a4, 0x40, 44
  /* FPU integer result paired in D with an independent integer instruction */
  .balign 8
  fcvt.wu.s a1, f3
  addi a2, zero, 9
  add a3, a1, a2
  check a3, 13, 45

  /* Integer results to FP operations at distance 1: ALU, load, MUL, DIV */
  li a1, 5
  fcvt.s.w f2, a1
  fcheck f2, 0x40a00000, 50
  lw a1, 16(s0)
  fmv.w.x f2, a1
  fcheck f2, 0x40400000, 51
  li a1, 6
  li a2, 7
  mul a3, a1, a2
  fcvt.s.wu f2, a3
  fcheck f2, 0x42280000, 52      /* 42.0 */
  div a3, a3, a2
  fcvt.s.w f2, a3
  fcheck f2, 0x40c00000, 53      /* 6.0 */
  lw a1, 16(s0)
  addi a1, a1, 0
  fmv.w.x f2, a1
  fadd.s f2, f2, f2
  fcheck f2, 0x40c00000, 54

  /* Write after write */
  fadd.s f5, f30, f30
  flw f5, 0(s0)
  fcheck f5, 0x40400000, 60
  flw f5, 4(s0)
  fadd.s f5, f30, f30
  fcheck f5, F_TWO, 61
  fdiv.s f5, f3, f31
  li a1, 0x41200000
  fmv.w.x f5, a1
  fcheck f5, 0x41200000, 62
  fsqrt.s f5, f3
  flw f5, 0(s0)
  fcheck f5, 0x40400000, 63
  /* An FLW and an independent FPU operation in one pair, and an FSW with one */
  .balign 8
  flw f6, 4(s0)
  fmul.s f7, f31, f31
  fsw f7, 20(s0)
  fadd.s f8, f6, f7
  lw a1, 20(s0)
  check a1, 0x40800000, 64
  fcheck f8, 0x41000000, 65

  /* FDIV.S and FSQRT.S on the wrong path of an older mispredicted branch. The first
   * execution of a taken branch misses in the BTB and is predicted not taken: the divide
   * after it (in the same pair) is cancelled in E1. In the loop, the last execution of the
   * backward branch is predicted taken and falls through: the divide at the loop head
   * fetched after it is cancelled likewise. */
  fset f9, 0x12345678
  fset f10, 0x12345678
  .balign 8
  beq zero, zero, 2f
  fdiv.s f9, f11, f3
  fsqrt.s f10, f3
2:
  fcheck f9, 0x12345678, 70
  fcheck f10, 0x12345678, 71
  li s2, 4
  fset f12, F_PZERO
  fset f13, F_PZERO
  .balign 8
3:
  fdiv.s f14, f11, f31           /* 3.0 */
  fadd.s f12, f12, f14
  addi s2, s2, -1
  bnez s2, 3b
  fsqrt.s f13, f3                /* 2.0 */
  fcheck f12, 0x41400000, 72     /* 12.0 */
  fcheck f13, F_TWO, 73
  /* A divide right after the cancelled ones starts from a clean state */
  fdiv.s f15, f11, f3
  fcheck f15, 0x3fc00000, 74     /* 1.5 */
  frflags a1
  check a1, 0, 75
  pass
