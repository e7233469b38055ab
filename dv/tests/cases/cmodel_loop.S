/* Program of the C++-driven model (dv/unit/cmodel, od_top_cmodel.cc): the loop
 * li x10, 5; l: addi x10, x10, -1; nop; bne x10, x0, l with l 8-byte aligned, once in the
 * assembler's compressed forms and once in 32-bit forms, then a short run of mixed
 * instructions (ALU, multiply and divide, loads and stores of the X DTCM, a call and return, a
 * counted loop with a forward branch, an FP add), each result checked; it passes through
 * tohost. Retires about 200 instructions with the start-up code. */
#include "od_test.h"

  .section .data
  .balign 8
cm_buf:
  .word 0x11223344
  .word 0
  .word 0
  .word 0

  .text
  .balign 4
cm_add3:
  add a0, a0, a1
  add a0, a0, a2
  ret

TEST_BEGIN
  /* the loop in compressed forms */
  li x10, 5
  .balign 8
cm_loop_c:
  addi x10, x10, -1
  nop
  bne x10, x0, cm_loop_c
  check x10, 0, 1

  /* the loop in 32-bit forms */
  .option push
  .option norvc
  li x10, 5
  .balign 8
cm_loop_w:
  addi x10, x10, -1
  nop
  bne x10, x0, cm_loop_w
  .option pop
  check x10, 0, 2

  /* mixed instructions */
  li s0, 1234
  li s1, -77
  mul s2, s0, s1
  check s2, -95018, 3
  div s3, s2, s0
  check s3, -77, 4
  rem s4, s0, s1
  check s4, 2, 5
  la s5, cm_buf
  lw t0, 0(s5)
  slli t1, t0, 4
  sw t1, 4(s5)
  lh t2, 6(s5)
  check t2, 0x1223, 6
  sb s1, 8(s5)
  lbu t3, 8(s5)
  check t3, 0xB3, 7
  li a0, 3
  li a1, 40
  li a2, 500
  call cm_add3
  check a0, 543, 8
  /* a counted loop with a forward branch taken on odd counts */
  li t4, 9
  li t5, 0
cm_count:
  andi t0, t4, 1
  beqz t0, cm_even
  addi t5, t5, 10
cm_even:
  addi t5, t5, 1
  addi t4, t4, -1
  bnez t4, cm_count
  check t5, 59, 9
  /* FP: 1.5 + 2.25 = 3.75 */
  li t0, 0x3FC00000
  fmv.w.x ft0, t0
  li t0, 0x40100000
  fmv.w.x ft1, t0
  fadd.s ft2, ft0, ft1
  fmv.x.w t1, ft2
  check t1, 0x40700000, 10
  sltu t2, s1, s0
  check t2, 0, 11
  xor t3, s0, s1
  srai t3, t3, 3
  check t3, -148, 12
  pass
