/* Benchmark: 64-tap Q15 FIR over 256 samples in DTCM, samples in the X DTCM and coefficients
 * in the Y DTCM. y[n] = sat16((sum_k 2 * x[n + k] * h[k] + 2^15) >> 16).
 *
 * Inner loop (fully unrolled, 64 taps): 32 dual X/Y loads PLXY with post-modify of both
 * pointers, each bringing two samples and two coefficients, and 32 MAC2.HQ (two Q15 MACs
 * each). Software pipelined over two register sets: each MAC2.HQ uses the data of the PLXY
 * two pairs earlier and issues as the older instruction of a pair with the PLXY that reloads
 * its registers, so every cycle issues one MAC2.HQ and one PLXY. A word load needs an
 * aligned pointer, so odd outputs read a copy of the samples shifted by one (xs[i] = x[i+1]);
 * each outer iteration computes an even output (a0, pointers p0/p4) and an odd one (a1,
 * p1/p5). Samples and coefficients are pseudo-random in [-2048, 2047].
 *
 * Measured with mcycle and minstret: the inner loop in steady state (two copies of the
 * 60-instruction body, the difference of a 4-copy and a 2-copy run over modulo pointers, so
 * that the fixed cost of the counter reads cancels) and the whole kernel (256 outputs). The
 * figures are left in t0..t3 by the instructions at bench_report (inner cycles, inner
 * instructions, kernel cycles, kernel instructions), where the commit trace shows them. The
 * outputs are checked against a scalar computation of the same formula; a mismatch fails
 * with the index of the output plus one. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define NS 256
#define NT 64

  .section .bss
  .balign 8
xs_even:
  .space 2 * (NS + NT)
xs_odd:
  .space 2 * (NS + NT)
yout:
  .space 2 * NS
  .section .ydata, "aw"
  .balign 8
coef:
  .space 2 * NT

/* 30 pairs: each MAC2.HQ uses the registers loaded two pairs earlier */
.macro fir_body acc, px, py
  .rept 15
  mac2_hq \acc, 10, 11
  plxy 10, 11, \px, \py, 3
  mac2_hq \acc, 12, 13
  plxy 12, 13, \px, \py, 3
  .endr
.endm

.macro fir_meas
  fir_body 0, 0, 0
.endm

/* dst_c, dst_i: cycles and instructions of n copies of body, in steady state */
.macro measure dst_c, dst_i, body, n
  .balign 8
  csrr t0, mcycle
  csrr t1, minstret
  .rept \n
  \body
  .endr
  csrr t2, mcycle
  csrr t3, minstret
  sub s10, t2, t0
  sub s11, t3, t1
  .balign 8
  csrr t0, mcycle
  csrr t1, minstret
  .rept 2 * \n
  \body
  .endr
  csrr t2, mcycle
  csrr t3, minstret
  sub \dst_c, t2, t0
  sub \dst_i, t3, t1
  sub \dst_c, \dst_c, s10
  sub \dst_i, \dst_i, s11
.endm

TEST_BEGIN
  .option push
  .option norvc
  /* inputs: x[i] and xs[i] = x[i + 1], h[k]; a linear congruential sequence */
  li a0, 12345
  li a1, 1103515245
  la s0, xs_even
  la s1, xs_odd
  li t0, NS + NT
1:
  mul a0, a0, a1
  addi a0, a0, 1234
  srli t1, a0, 20
  addi t1, t1, -2048
  sh t1, 0(s0)
  sh t1, -2(s1)
  addi s0, s0, 2
  addi s1, s1, 2
  addi t0, t0, -1
  bnez t0, 1b
  la s0, coef
  li t0, NT
2:
  mul a0, a0, a1
  addi a0, a0, 1234
  srli t1, a0, 20
  addi t1, t1, -2048
  sh t1, 0(s0)
  addi s0, s0, 2
  addi t0, t0, -1
  bnez t0, 2b

  /* inner loop in steady state: p0 and p4 modulo over the samples and the coefficients */
  la s0, xs_even
  la s2, coef
  li t2, 2 * NT
  li t3, 1
  li t4, 4
  pset 0, 8
  bset 0, 8
  lset 0, 7
  pmode 0, 28
  mset 0, 29
  pset 4, 18
  bset 4, 18
  lset 4, 7
  pmode 4, 28
  mset 4, 29
  acc_clr 0
  plxy 10, 11, 0, 0, 3
  plxy 12, 13, 0, 0, 3
  measure s8, s9, fir_meas, 2
  /* the kernel: linear pointers */
  li t0, 0
  pmode 0, 5
  pmode 4, 5
  pmode 1, 5
  pmode 5, 5
  mset 1, 29
  mset 5, 29
  la s5, xs_even
  la s6, xs_odd
  la s3, yout
  addi s7, s3, 2 * NS
  .balign 8
  .globl bench_window_start
bench_window_start:
  csrr s10, mcycle
  csrr s11, minstret
  .balign 8
fir_iter:
  pset 0, 21
  acc_clr 0
  pset 4, 18
  acc_clr 1
  pset 1, 22
  pset 5, 18
  plxy 10, 11, 0, 0, 3
  plxy 12, 13, 0, 0, 3
  fir_body 0, 0, 0
  mac2_hq 0, 10, 11
  plxy 10, 11, 1, 1, 3
  mac2_hq 0, 12, 13
  plxy 12, 13, 1, 1, 3
  fir_body 1, 1, 1
  acc_ext 14, 0, 16, 1, 1, 1
  mac2_hq 1, 10, 11
  mac2_hq 1, 12, 13
  sh a4, 0(s3)
  acc_ext 15, 1, 16, 1, 1, 1
  addi s5, s5, 4
  addi s6, s6, 4
  addi s3, s3, 4
  sh a5, -2(s3)
  bne s3, s7, fir_iter
  .globl bench_window_end
bench_window_end:
  csrr t2, mcycle
  csrr t3, minstret
  sub s4, t2, s10
  sub s5, t3, s11

  /* check every output against the scalar formula */
  la s0, xs_even
  la s3, yout
  li s6, 0
3:
  la s2, coef
  mv t1, s0
  li t0, NT
  li a3, 0
4:
  lh a1, 0(t1)
  lh a2, 0(s2)
  mul a1, a1, a2
  add a3, a3, a1
  addi t1, t1, 2
  addi s2, s2, 2
  addi t0, t0, -1
  bnez t0, 4b
  slli a3, a3, 1
  li a1, 0x8000
  add a3, a3, a1
  srai a3, a3, 16
  lh a1, 0(s3)
  bne a1, a3, fir_bad
  addi s0, s0, 2
  addi s3, s3, 2
  addi s6, s6, 1
  li t0, NS
  bne s6, t0, 3b

  .globl bench_report
bench_report:
  mv t0, s8
  mv t1, s9
  mv t2, s4
  mv t3, s5
  pass
fir_bad:
  addi a0, s6, 1
  j od_exit
  .option pop
