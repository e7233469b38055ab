/* Timing: a MUL result used by the next instruction costs one stall cycle (timing table:
 * "MUL to dependent, next cycle: 1 stall"). MUL issues only in slot 1, so two MULs never
 * pair. Measured block: two MULs, each reading the previous one's result: 2 * (1 + 1 stall)
 * = 4 cycles. Calibration block: two MULs of two interleaved chains (each result used two
 * cycles later, no stall): 2 cycles. Expected difference over N blocks: 2 * N. */
#include "od_timing.h"

#define N 16

.macro body_dep
  mul a1, a1, a2
  mul a1, a1, a2
.endm

.macro body_indep
  mul a1, a1, a2
  mul a3, a3, a2
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 1
  li a2, 3
  li a3, 1
  time_block s0, body_dep, N
  time_block s1, body_indep, N
  check s1, 2 * N, 1
  sub a0, s0, s1
  check a0, 2 * (OD_SPEC_L_MUL - 1) * N, 2
  .option pop
  pass
