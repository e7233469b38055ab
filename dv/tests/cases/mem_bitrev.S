/* Bit-reversed pointer updates over several passes with no reload (DSP-extension chapter,
 * pointer update: k = log2(l) rounded down, e = log2 of the access size; bits [k-1:e] of the
 * pointer and of the modifier are added with the reversed carry and the carry out of bit e is
 * discarded, so after 2^(k-e) updates the pointer is back at offset 0; the buffer starts at a
 * multiple of 2^k). Each buffer holds its element indices; the program computes the expected
 * index of access t by a software bit reversal: index(t) = rev(rev(index(0)) + t * rev(m /
 * size)) over k - e bits.
 *   A. the 256-point FFT reorder: 256 words (l = 1024), m = 512, PLW post-modify, two passes;
 *   B. 64 halfwords with l = 160 (taken as 128), m = 64, PLH post-modify, two passes;
 *   C. 16 words, m = 16 (a quarter of the buffer), PLW post-modify from index 1, 24 loads;
 *   D. PLXY with both pointers bit-reversed over 8-word buffers in X and Y, 16 dual loads.
 * A failing access returns 100 * case + the access number (below 100) or its case code. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 1024
bufa:
  .set .Li, 0
  .rept 256
  .word .Li
  .set .Li, .Li + 1
  .endr
  .balign 128
bufb:
  .set .Li, 0
  .rept 64
  .half .Li
  .set .Li, .Li + 1
  .endr
  .balign 64
bufc:
  .set .Li, 0
  .rept 16
  .word .Li
  .set .Li, .Li + 1
  .endr
  .balign 32
bufx:
  .set .Li, 0
  .rept 8
  .word .Li
  .set .Li, .Li + 1
  .endr
  .section .ydata, "aw"
  .balign 32
bufy:
  .set .Li, 0
  .rept 8
  .word 0x100 + .Li
  .set .Li, .Li + 1
  .endr

  .text
/* a0 = the low a1 bits of a0 reversed; uses t3, t4 */
rev_bits:
  li t3, 0
  mv t4, a1
1:
  slli t3, t3, 1
  andi t2, a0, 1
  or t3, t3, t2
  srli a0, a0, 1
  addi t4, t4, -1
  bnez t4, 1b
  mv a0, t3
  ret

/* Expected index of access s3 (counting from 0) with start index s4, modifier index s5, over
 * s6 bits: a0 = rev(rev(s4) + s3 * rev(s5)) mod 2^s6. Uses a0..a3, t2..t4. */
expect_index:
  mv a2, ra
  mv a0, s5
  mv a1, s6
  call rev_bits
  mul a3, a0, s3
  mv a0, s4
  call rev_bits
  add a0, a0, a3
  li t3, 1
  sll t3, t3, s6
  addi t3, t3, -1
  and a0, a0, t3
  call rev_bits
  mv ra, a2
  ret

TEST_BEGIN
  .option push
  .option norvc
  j start
.macro access_case ptrbuf, len, mod, start_idx, bits, count, half, code
  la t0, \ptrbuf
  bset 0, 5
  li t1, \start_idx
  slli t1, t1, 2 - \half
  add t0, t0, t1
  pset 0, 5
  li t0, \len
  lset 0, 5
  li t0, \mod
  mset 0, 5
  li t0, 2
  pmode 0, 5
  li s3, 0
  li s4, \start_idx
  li s5, \mod >> (2 - \half)
  li s6, \bits
.Lacc\@:
  .if \half
  plh 11, 0, 1
  .else
  plw 11, 0, 1
  .endif
  mv s11, a1
  call expect_index
  beq a0, s11, .Lok\@
  li a0, \code
  j od_exit
.Lok\@:
  addi s3, s3, 1
  li t0, \count
  bltu s3, t0, .Lacc\@
.endm
start:
  access_case bufa, 1024, 512, 0, 8, 512, 0, 1
  access_case bufb, 160, 64, 0, 6, 128, 1, 2
  access_case bufc, 64, 16, 1, 4, 24, 0, 3
  /* D: X pointer p1 over bufx, Y pointer p5 over bufy, both bit-reversed, m = 16 */
  la t0, bufx
  pset 1, 5
  la t0, bufy
  pset 5, 5
  li t0, 32
  lset 1, 5
  lset 5, 5
  li t0, 16
  mset 1, 5
  mset 5, 5
  li t0, 2
  pmode 1, 5
  pmode 5, 5
  li s3, 0
  li s4, 0
  li s5, 4
  li s6, 3
6:
  plxy 11, 12, 1, 1, 3
  mv s11, a1
  mv s2, a2
  call expect_index
  bne a0, s11, 7f
  addi a0, a0, 0x100
  bne a0, s2, 7f
  addi s3, s3, 1
  li t0, 16
  bltu s3, t0, 6b
  .option pop
  pass
7:
  fail 4
