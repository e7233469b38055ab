/* Benchmark: 64-tap Q15 FIR over 256 samples in DTCM, samples in the X DTCM and coefficients
 * in the Y DTCM. y[n] = sat16((sum_k 2 * x[n + k] * h[k] + 2^15) >> 16).
 *
 * The kernel runs in the two nested zero-overhead hardware loops over one unshifted sample
 * buffer: the X half of a dual load is performed at any alignment inside the X DTCM, so the
 * sliding window of an odd output reads its sample pairs at odd halfword addresses (2 mod 4:
 * half of them inside an 8-byte row, half across into the next row, read from both X banks in
 * the same cycle with the timing of an aligned load). Each iteration of the outer loop (loop
 * 1, 128 iterations) computes an even output (accumulator a0, pointers p0/p4, word-aligned
 * samples) and an odd one (a1, p1/p5, samples at halfword offsets). The inner loop (loop 0, 4
 * iterations) is 16 pairs of one MAC2.HQ and one dual X/Y load PLXY with post-modify of both
 * pointers, in blocks of four pairs for each output in turn: each PLXY brings two samples and
 * two coefficients, each MAC2.HQ (two Q15 MACs) uses the registers loaded by the PLXY two
 * pairs earlier of the same output (two register sets per output) and issues as the older
 * instruction of a pair with the PLXY that reloads them, so every cycle issues one MAC2.HQ and
 * one PLXY. Two PLXY per output before the inner loop start the software pipeline; the last
 * two of the inner loop read four taps past the end, unused. The coefficient pointers are
 * modulo over the 64 coefficients and four padding halfwords (34 loads of 4 bytes per output),
 * so they return to the first coefficient by themselves. The blocks of four make the Y reads
 * use each 8-byte bank of the Y DTCM two consecutive cycles out of four, as a linear walk
 * would, which leaves the other bank to AXI slave bursts. The extraction of the even output
 * and the set-up of the next sample pointer p0 end the outer body; the odd output and the
 * packing of both outputs into one word are done at the start of the next outer iteration,
 * paired with the other pointer set-up and the four first PLXY, and the word is stored
 * (post-modified pointer p3) at the end of that iteration (the first iteration stores the
 * cleared accumulators into a word before the outputs). Every instruction of the outer body
 * pairs (a NOP pairs with the LP.SETUP of the inner loop). Both bodies start on an 8-byte
 * boundary and consist of whole fetch lines, so that they fit the loop buffer, the fetch
 * line rate keeps up with the issue and every back edge is free.
 *
 * Measured with mcycle and minstret: the inner loop in steady state (the difference of an
 * 8-iteration and a 4-iteration run of the same inner hardware loop over modulo pointers, so
 * that the loop set-up and the counter reads cancel) and the whole kernel (256 outputs). The
 * figures are left in t0..t3 by the instructions at bench_report (inner cycles, inner
 * instructions, kernel cycles, kernel instructions), where the commit trace shows them.
 * The symbols lb_window_start and lb_window_end enclose the outer body: the testbench counts
 * the ITCM reads of its lines after the first outer back edge retires and fails the program
 * unless there are none. bench_window_start and bench_window_end enclose the kernel for the
 * run with AXI slave traffic. The outputs are checked against a scalar computation of the
 * same formula; a mismatch fails with the index of the output plus one. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

#define NS 256
#define NT 64
/* taps read past the end of the coefficients and of the samples */
#define NPAD 4

  .section .bss
  .balign 8
xs:
  .space 2 * (NS + NT + NPAD)
  .balign 8
ydummy:
  .space 4
yout:
  .space 2 * NS
  .section .ydata, "aw"
  .balign 8
coef:
  .space 2 * (NT + NPAD)

/* The inner-loop body: 16 pairs, 16 taps of each output; the label 9 is on its last
 * instruction. Registers: a0..a3 even output, s0, s1, s2, s3 odd output. */
.macro fir_block_even
  mac2_hq 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_hq 0, 12, 13
  plxy 12, 13, 0, 0, 3
  mac2_hq 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_hq 0, 12, 13
  plxy 12, 13, 0, 0, 3
.endm
.macro fir_inner
  fir_block_even
  mac2_hq 1, 8, 9
  plxy 8, 9, 1, 1, 3
  mac2_hq 1, 18, 19
  plxy 18, 19, 1, 1, 3
  mac2_hq 1, 8, 9
  plxy 8, 9, 1, 1, 3
  mac2_hq 1, 18, 19
  plxy 18, 19, 1, 1, 3
  fir_block_even
  mac2_hq 1, 8, 9
  plxy 8, 9, 1, 1, 3
  mac2_hq 1, 18, 19
  plxy 18, 19, 1, 1, 3
  mac2_hq 1, 8, 9
  plxy 8, 9, 1, 1, 3
  mac2_hq 1, 18, 19
9:
  plxy 18, 19, 1, 1, 3
.endm

/* the PLXY that start the software pipeline */
.macro fir_prologue
  plxy 10, 11, 0, 0, 3
  plxy 12, 13, 0, 0, 3
  plxy 8, 9, 1, 1, 3
  plxy 18, 19, 1, 1, 3
.endm

/* dst_c, dst_i: cycles and instructions of n iterations of the inner loop, in steady state */
.macro measure dst_c, dst_i, n
  acc_clr 0
  acc_clr 1
  fir_prologue
  .balign 8
  li a6, \n
  csrr t0, mcycle
  csrr t1, minstret
  lp_setup 0, 16, 9f
  fir_inner
  csrr t2, mcycle
  csrr t3, minstret
  sub s10, t2, t0
  sub s11, t3, t1
  acc_clr 0
  acc_clr 1
  fir_prologue
  .balign 8
  li a6, 2 * \n
  csrr t0, mcycle
  csrr t1, minstret
  lp_setup 0, 16, 9f
  fir_inner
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
  /* inputs: x[i], h[k]; a linear congruential sequence */
  li a0, 12345
  li a1, 1103515245
  la s0, xs
  li t0, NS + NT
1:
  mul a0, a0, a1
  addi a0, a0, 1234
  srli t1, a0, 20
  addi t1, t1, -2048
  sh t1, 0(s0)
  addi s0, s0, 2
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

  /* pointers modulo over 68 halfwords: p0 the samples from x[0], p1 the samples from x[1]
   * (halfword offsets), p4 and p5 coefficients; all modifiers 4 */
  la s0, xs
  addi s1, s0, 2
  la s2, coef
  li t2, 2 * (NT + NPAD)
  li t3, 1
  li t4, 4
  pset 0, 8
  bset 0, 8
  lset 0, 7
  pmode 0, 28
  mset 0, 29
  pset 1, 9
  bset 1, 9
  lset 1, 7
  pmode 1, 28
  mset 1, 29
  pset 4, 18
  bset 4, 18
  lset 4, 7
  pmode 4, 28
  mset 4, 29
  pset 5, 18
  bset 5, 18
  lset 5, 7
  pmode 5, 28
  mset 5, 29
  /* inner loop in steady state: 4 iterations */
  measure s8, s9, 4

  /* the kernel: sample pointers linear, coefficient pointers stay modulo from the first
   * coefficient, p3 the output pointer (first store into the word before the outputs);
   * s5 the sample pointer of the next even output, s6 that of the current odd output */
  li t0, 0
  pmode 0, 5
  pmode 1, 5
  pmode 3, 5
  la t1, coef
  pset 4, 6
  pset 5, 6
  la t1, ydummy
  pset 3, 6
  mset 3, 29
  la s5, xs
  pset 0, 21
  addi s5, s5, 4
  la s6, xs + 2
  li a7, NS / 2
  li a6, 4
  li a4, 0
  acc_clr 0
  acc_clr 1
  .balign 8
  .globl bench_window_start
bench_window_start:
  csrr s10, mcycle
  csrr s11, minstret
  nop
  lp_setup 1, 17, lb_window_last
  .globl lb_window_start
lb_window_start:
  /* the odd output and the packing of the previous iteration, set-up of this one */
  pset 1, 22
  acc_ext 15, 1, 16, 1, 1, 1
  plxy 10, 11, 0, 0, 3
  acc_clr 0
  plxy 12, 13, 0, 0, 3
  od_simd 0, 7, 14, 14, 15
  plxy 8, 9, 1, 1, 3
  acc_clr 1
  plxy 18, 19, 1, 1, 3
  addi s6, s6, 4
  nop
  lp_setup 0, 16, 9f
  fir_inner
  /* the store of the previous iteration, the even output, the next sample pointer p0 */
  psw 3, 14, 1
  acc_ext 14, 0, 16, 1, 1, 1
  pset 0, 21
lb_window_last:
  addi s5, s5, 4
  .globl lb_window_end
lb_window_end:
  /* the odd output and the store of the last iteration */
  acc_ext 15, 1, 16, 1, 1, 1
  nop
  od_simd 0, 7, 14, 14, 15
  psw 3, 14, 1
  .globl bench_window_end
bench_window_end:
  csrr t2, mcycle
  csrr t3, minstret
  sub s4, t2, s10
  sub s5, t3, s11

  /* check every output against the scalar formula */
  la s0, xs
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
