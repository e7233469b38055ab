/* Bit-reversed pointer updates over buffers aligned to their length (the DSP-extension
 * chapter's pointer-update table): bits [k-1:e] of the pointer and the modifier are added with
 * the reversed carry and the carry out of the element bit e is discarded, so consecutive passes
 * over a buffer wrap to offset 0 with no reload. Three passes of an 8-point word buffer (PLW
 * post-modify) in the Y DTCM; two passes of a 16-point halfword buffer (PLH pre-modify) and
 * one pass of PSH post-modify stores in the X DTCM; eight dual X/Y loads whose X pointer is
 * bit-reversed over four words and whose Y pointer is linear. Expected orders are the
 * bit-reversed index sequences of the specification's worked example. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 32
hbuf:                           /* 16 halfwords 0x300 + i */
  .half 0x300, 0x301, 0x302, 0x303, 0x304, 0x305, 0x306, 0x307
  .half 0x308, 0x309, 0x30a, 0x30b, 0x30c, 0x30d, 0x30e, 0x30f
hout:
  .space 32
xw:                             /* four words, at a multiple of 16 */
  .word 0x400, 0x401, 0x402, 0x403
exp_w:                          /* words of one 8-point pass: indices 0, 4, 2, 6, 1, 5, 3, 7 */
  .word 0x200, 0x204, 0x202, 0x206, 0x201, 0x205, 0x203, 0x207
exp_h:                          /* one pre-modify pass of 16 halfwords: from index 8 to 0 */
  .word 0x308, 0x304, 0x30c, 0x302, 0x30a, 0x306, 0x30e, 0x301
  .word 0x309, 0x305, 0x30d, 0x303, 0x30b, 0x307, 0x30f, 0x300
rev16:                          /* bit-reversed order of 16 */
  .word 0, 8, 4, 12, 2, 10, 6, 14, 1, 9, 5, 13, 3, 11, 7, 15
exp_x:                          /* X words of the dual loads: indices 0, 2, 1, 3 */
  .word 0x400, 0x402, 0x401, 0x403

  .section .ydata, "aw"
  .balign 32
wbuf:
  .word 0x200, 0x201, 0x202, 0x203, 0x204, 0x205, 0x206, 0x207
ylin:
  .word 0x500, 0x501, 0x502, 0x503, 0x504, 0x505, 0x506, 0x507

TEST_BEGIN
  .option push
  .option norvc
  li t2, 2                      /* mode 2, bit-reversed */
  /* words: p0 over wbuf, l = 32 (k = 5), m = 16, three passes without a reload */
  la s2, wbuf
  li t0, 16
  li t1, 32
  pset 0, 18
  bset 0, 18
  lset 0, 6
  mset 0, 5
  pmode 0, 7
  li s5, 3
1:
  la s7, exp_w
  li s6, 8
2:
  plw 10, 0, 1
  lw a1, 0(s7)
  check_eq a0, a1, 1
  addi s7, s7, 4
  addi s6, s6, -1
  bnez s6, 2b
  pget 10, 0
  check_eq a0, s2, 2            /* back at offset 0 after each pass */
  addi s5, s5, -1
  bnez s5, 1b

  /* halfwords: p1 over hbuf, l = 32 (k = 5, 16 halfwords), m = 16, pre-modify, two passes */
  la s3, hbuf
  pset 1, 19
  bset 1, 19
  lset 1, 6
  mset 1, 5
  pmode 1, 7
  li s5, 2
3:
  la s7, exp_h
  li s6, 16
4:
  plh 10, 1, 2
  lw a1, 0(s7)
  check_eq a0, a1, 3
  addi s7, s7, 4
  addi s6, s6, -1
  bnez s6, 4b
  pget 10, 1
  check_eq a0, s3, 4
  addi s5, s5, -1
  bnez s5, 3b

  /* halfword stores: p2 over hout, value i stored at index rev16[i], then hout[j] = rev16[j] */
  la s4, hout
  pset 2, 20
  bset 2, 20
  lset 2, 6
  mset 2, 5
  pmode 2, 7
  li a2, 0
  li s6, 16
5:
  psh 2, 12, 1
  addi a2, a2, 1
  addi s6, s6, -1
  bnez s6, 5b
  pget 10, 2
  check_eq a0, s4, 5
  la s7, rev16
  mv s8, s4
  li s6, 16
6:
  lhu a0, 0(s8)
  lw a1, 0(s7)
  check_eq a0, a1, 6
  addi s7, s7, 4
  addi s8, s8, 2
  addi s6, s6, -1
  bnez s6, 6b

  /* dual X/Y load: X p3 over xw, l = 16 (k = 4), m = 8, bit-reversed; Y p4 over ylin,
   * linear, m = 4; both post-modified */
  la s9, xw
  li t0, 8
  li t1, 16
  pset 3, 25
  bset 3, 25
  lset 3, 6
  mset 3, 5
  pmode 3, 7
  la s10, ylin
  li t0, 4
  li t3, 0
  pset 4, 26
  mset 4, 5
  pmode 4, 28
  la s7, exp_x
  li a3, 0x500
  li a5, 0
  li s6, 8
7:
  plxy 10, 11, 3, 0, 3
  andi t4, a5, 3
  slli t4, t4, 2
  add t4, t4, s7
  lw a4, 0(t4)
  check_eq a0, a4, 7
  check_eq a1, a3, 8
  addi a3, a3, 1
  addi a5, a5, 1
  addi s6, s6, -1
  bnez s6, 7b
  pget 10, 3
  check_eq a0, s9, 9
  pass
  .option pop
