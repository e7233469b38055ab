/* Timing of the exact-rule custom-0 forms (xop 3) and Q31 x Q31 rounded (xop 2): the timing
 * chapter's row "exact-rule forms (xop 3) and rounded Q31 x Q31 (xop 2) to MAC on the same
 * accumulator" (L = 1, one issue cycle each). Measured block, N copies: six xop 3 and xop 2
 * forms on one accumulator (Q31 x Q31 floor and rounded, plain and saturating, MAC2.HQ.X,
 * MACWLS.Q.X), each paired with an ALU instruction: one per cycle, 6 cycles per block (the
 * accumulator forwarded in E2). */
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
  x_with_alu od_macx 6, 4, XOP_RND, 0, 11, 12     /* MACWWR.Q.X */
  x_with_alu od_macx 7, 5, XOP_EXACT, 0, 11, 12   /* MSUWWS.Q.X */
  x_with_alu od_macx 0, 3, XOP_EXACT, 0, 11, 12   /* MAC2.HQ.X */
  x_with_alu od_macx 5, 0, XOP_EXACT, 0, 11, 12   /* MACWLS.Q.X */
  x_with_alu od_macx 7, 4, XOP_RND, 0, 11, 12     /* MACWWRS.Q.X */
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x40000000
  li a2, 0x00030001
  li a5, 0
  acc_clr 0
  time_block s0, body_x_chain, N
  check s0, 6 * N, 1
  .option pop
  pass
