/* Timing of the exact-rule custom-0 forms (xop 1), Q31 x Q31 rounded (xop 2) and MULH.WQ:
 * the timing chapter's rows "exact-rule forms (xop 1) and rounded Q31 x Q31 (xop 2) to MAC on
 * the same accumulator" (L = 1, one issue cycle each) and "MULH.WQ to GPR consumer" (L = 2,
 * like MULHR.WQ), and the flags of MULH.WQ to a predicate (L = 2, as MULHR.WQ). Measured
 * blocks, N copies each:
 * - six xop 1 and xop 2 forms on one accumulator (Q31 x Q31 floor and rounded, plain and
 *   saturating, MAC2.HQ.X, MACWLS.Q.X), each paired with an ALU instruction: one per cycle,
 *   6 cycles per block (the accumulator forwarded in E2);
 * - MULH.WQ then a dependent ADD: one stall, 2 cycles per block; with an independent ADD the
 *   two pair: 1 cycle;
 * - MULH.WQ then an instruction predicated on V of the MULH.WQ destination: one stall more
 *   than with a predicate on a static flag (2 cycles per block). */
#include "od_timing.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

#define N 16

/* an ALU instruction, then the instruction given: the two pair */
.macro x_with_alu insn:vararg
  addi a5, a5, 1
  \insn
.endm

.macro body_x_chain
  x_with_alu od_macx 6, 4, XOP_EXACT, 0, 11, 12   /* MACWW.Q.X */
  x_with_alu od_macx 6, 4, XOP_RND, 0, 11, 12   /* MACWWR.Q.X */
  x_with_alu od_macx 7, 5, XOP_EXACT, 0, 11, 12   /* MSUWWS.Q.X */
  x_with_alu od_macx 0, 3, XOP_EXACT, 0, 11, 12   /* MAC2.HQ.X */
  x_with_alu od_macx 5, 0, XOP_EXACT, 0, 11, 12   /* MACWLS.Q.X */
  x_with_alu od_macx 7, 4, XOP_RND, 0, 11, 12   /* MACWWRS.Q.X */
.endm
.macro body_mulh_use
  mulh_wq 13, 11, 12
  add a4, a3, a4
.endm
.macro body_mulh_indep
  mulh_wq 13, 11, 12
  add a4, a5, a4
.endm
.macro body_mulh_flag
  mulh_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 11
.endm
.macro body_mulh_static
  mulh_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x40000000
  li a2, 0x00030001
  li a3, 1
  li a4, 0
  li a5, 0
  acc_clr 0
  time_block s0, body_x_chain, N
  check s0, 6 * N, 1
  time_block s0, body_mulh_use, N
  time_block s1, body_mulh_indep, N
  check s1, N, 2
  sub a0, s0, s1
  check a0, N, 3
  time_block s0, body_mulh_flag, N
  time_block s1, body_mulh_static, N
  check s1, 2 * N, 4
  sub a0, s0, s1
  check a0, N, 5
  .option pop
  pass
