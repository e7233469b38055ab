/* Corner case: a dual X/Y load and an AXI burst hitting one bank in the cycle a modulo
 * pointer wraps. Run with AXI traffic aimed at the same Y DTCM bank (+axi_traffic=fixed
 * +axi_traffic_bank=0 +expect_wrap_conflict): the testbench counts the cycles in which the
 * core's Y request is at the last element of the modulo buffer (symbol wrap_ybuf_last)
 * while the slave requests that bank, and whether the slave was granted in that cycle,
 * between bench_window_start and bench_window_end (the dual loads).
 *
 * The Y pointer p4 is modulo, base at a word offset 4 (not aligned to the length), modifier
 * 16 and length 7 * 16, so every Y access is in bank 0 and the pointer wraps every 7 loads;
 * the X pointer p0 runs linearly over 2 * K + 2 words. Each cycle issues one PLXY with a
 * MAC2.H of the data loaded two pairs earlier (as in the FIR), so the core holds the Y bank
 * in consecutive cycles and the starvation counter grants the slave at every phase of the
 * wrap (7 and 9 are coprime). Checks: the MAC sum against a scalar computation with plain
 * loads and the modulo index, and both final pointers. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define K 63
#define NLOADS (2 * K)
#define YELEMS 7
#define YSTRIDE 16

  .data
  .balign 8
xbuf:
  .set i, 0
  .rept NLOADS + 2
  .word ((i * 37 + 11) & 0xff) | ((((i * 53 + 7) & 0xff) - 128) << 16)
  .set i, i + 1
  .endr

  .section .ydata, "aw"
  .balign 16
ybuf:
  .set j, 0
  .rept YELEMS
  .word 0xdead0000 | j
  .word ((j * 29 + 3) & 0xff) | ((((j * 71 + 5) & 0xff) - 128) << 16)
  .word 0x0bad0000 | j
  .word 0x0f0f0000 | j
  .set j, j + 1
  .endr
  .globl wrap_ybuf_last
  .set wrap_ybuf_last, ybuf + 4 + (YELEMS - 1) * YSTRIDE

TEST_BEGIN
  la s0, xbuf
  la s1, ybuf
  addi s1, s1, 4             /* modulo base and first element */
  li t0, 4
  li t1, YSTRIDE
  li t2, YELEMS * YSTRIDE
  li t3, 1
  pset 0, 8                  /* p0 = xbuf, linear, m = 4 */
  mset 0, 5
  pmode 0, 0
  pset 4, 9                  /* p4 = ybuf + 4, modulo, m = 16, b = ybuf + 4, l = 112 */
  mset 4, 6
  bset 4, 9
  lset 4, 7
  pmode 4, 28
  acc_clr 0
  .balign 8
  .globl bench_window_start
bench_window_start:
  plxy 10, 11, 0, 0, 3
  plxy 12, 13, 0, 0, 3
  .rept K
  mac2_h 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_h 0, 12, 13
  plxy 12, 13, 0, 0, 3
  .endr
  .globl bench_window_end
bench_window_end:
  acc_ext 14, 0, 0           /* a4 = low 32 bits of the sum */

  /* scalar computation of the same sum: y index modulo YELEMS */
  mv t4, s0
  li t5, NLOADS
  li a5, 0
  li a6, 0                   /* y index */
1:
  lh a0, 0(t4)
  lh a1, 2(t4)
  slli a2, a6, 4
  add a2, a2, s1
  lh a3, 0(a2)
  mul a3, a3, a0
  add a5, a5, a3
  lh a3, 2(a2)
  mul a3, a3, a1
  add a5, a5, a3
  addi t4, t4, 4
  addi a6, a6, 1
  li a7, YELEMS
  bne a6, a7, 2f
  li a6, 0
2:
  addi t5, t5, -1
  bnez t5, 1b
  check_eq a4, a5, 1

  /* pointers: X after NLOADS + 2 loads; Y after NLOADS + 2 loads modulo 7 */
  pget 10, 0
  addi a1, s0, 4 * (NLOADS + 2)
  check_eq a0, a1, 2
  pget 10, 4
  addi a1, s1, ((NLOADS + 2) % YELEMS) * YSTRIDE
  check_eq a0, a1, 3
  pass
