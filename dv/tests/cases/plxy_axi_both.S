/* A dual X/Y load under AXI slave traffic into both DTCMs (+axi_traffic=both
 * +axi_traffic_bank=0: FIXED bursts aimed at bank 0 of a free region of the X and of the Y
 * DTCM, two writers and two readers that check their data). The X pointer p0 and the Y
 * pointer p4 are modulo over 8 elements 16 bytes apart, so every access of both halves is in
 * bank 0 and the core holds both banks in consecutive cycles. Each cycle issues one PLXY with
 * a MAC2.H of the data loaded two pairs earlier (one pair per cycle without traffic, timing
 * chapter). Timing chapter, "AXI slave traffic": the slave takes at most 1 cycle in 9 from the
 * core per bank, and a dual load stalls at most 1 cycle per refused cycle, so over a window of
 * C cycles it stalls at most 2 * ceil(C / 9) cycles. Measured: C, the cycles of 2K pairs of
 * PLXY and MAC2.H, and C0, the same instruction pattern with an ADDI in place of the PLXY
 * (no DTCM access, one pair per cycle); checks 1 <= C - C0 <= 2 * ceil(C / 9) in each of
 * R runs (at least one cycle is taken: the traffic really met the loads), and the MAC sum
 * against a scalar computation with plain loads and the modulo index. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define K 32
#define R 4
#define ELEMS 8
#define STRIDE 16

  .option norvc
  .option norelax

  .data
  .balign 16
xbuf:
  .set i, 0
  .rept ELEMS
  .word ((i * 37 + 11) & 0xff) | ((((i * 53 + 7) & 0xff) - 128) << 16)
  .word 0x0bad0000 | i
  .word 0x0f0f0000 | i
  .word 0x0e0e0000 | i
  .set i, i + 1
  .endr

  .section .ydata, "aw"
  .balign 16
ybuf:
  .set j, 0
  .rept ELEMS
  .word ((j * 29 + 3) & 0xff) | ((((j * 71 + 5) & 0xff) - 128) << 16)
  .word 0xdead0000 | j
  .word 0x0bad0000 | j
  .word 0x0f0f0000 | j
  .set j, j + 1
  .endr

  .text
/* s5 = cycles of 2K pairs: MAC2.H with PLXY (accumulator 0) */
.macro run_plxy
  plxy 10, 11, 0, 0, 3
  plxy 12, 13, 0, 0, 3
  .balign 8
  csrr t0, mcycle
  .rept K
  mac2_h 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_h 0, 12, 13
  plxy 12, 13, 0, 0, 3
  .endr
  csrr t1, mcycle
  sub s5, t1, t0
.endm

/* s6 = cycles of the same pattern with ADDI in place of PLXY (accumulator 1) */
.macro run_calib
  .balign 8
  csrr t0, mcycle
  .rept K
  mac2_h 1, 10, 11
  addi a6, a6, 1
  mac2_h 1, 12, 13
  addi a7, a7, 1
  .endr
  csrr t1, mcycle
  sub s6, t1, t0
.endm

TEST_BEGIN
  la s0, xbuf
  la s1, ybuf
  li t0, STRIDE
  li t1, ELEMS * STRIDE
  li t3, 1
  pset 0, 8                  /* p0 = xbuf, modulo, m = 16, b = xbuf, l = 128 */
  mset 0, 5
  bset 0, 8
  lset 0, 6
  pmode 0, 28
  pset 4, 9                  /* p4 = ybuf, the same over the Y buffer */
  mset 4, 5
  bset 4, 9
  lset 4, 6
  pmode 4, 28
  acc_clr 0
  li s4, R
  li s7, 9
  .globl bench_window_start
bench_window_start:
1:
  run_calib
  run_plxy
  sub a0, s5, s6
  blez a0, 8f                /* no cycle taken: the traffic did not meet the loads */
  addi a1, s5, 8
  divu a1, a1, s7
  slli a1, a1, 1             /* 2 * ceil(C / 9) */
  bgt a0, a1, 9f
  addi s4, s4, -1
  bnez s4, 1b
  .globl bench_window_end
bench_window_end:
  acc_ext 14, 0, 0           /* a4 = low 32 bits of the sum */

  /* scalar sum: R runs of 2K MACs over the loads 2 + 2K apart, index modulo ELEMS */
  li a5, 0                   /* sum */
  li a6, 0                   /* element index of the current load */
  li s4, R
2:
  li t5, 2 * K
3:
  slli a2, a6, 4
  add a3, a2, s0
  add a2, a2, s1
  lh t0, 0(a3)
  lh t1, 0(a2)
  mul t0, t0, t1
  add a5, a5, t0
  lh t0, 2(a3)
  lh t1, 2(a2)
  mul t0, t0, t1
  add a5, a5, t0
  addi a6, a6, 1
  andi a6, a6, ELEMS - 1
  addi t5, t5, -1
  bnez t5, 3b
  addi a6, a6, 2             /* the two loads of each run that no MAC uses */
  andi a6, a6, ELEMS - 1
  addi s4, s4, -1
  bnez s4, 2b
  check_eq a4, a5, 1
  pass
8:
  fail 2
9:
  fail 3
