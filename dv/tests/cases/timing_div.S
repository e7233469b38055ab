/* Timing: DIV and REM hold E1 for 34 cycles (1 set-up, 32 iterations, 1 result) and the
 * younger instructions wait (timing table). Measured block: one DIV: 34 cycles; the next
 * DIV enters E1 when the previous one leaves. Calibration block: one ADD of a dependency
 * chain: 1 cycle. Expected over N blocks: 34 * N measured, N calibration, difference
 * 33 * N. REM is measured the same way. */
#include "od_timing.h"

#define N 4

.macro body_div
  div a1, a2, a3
.endm

.macro body_rem
  remu a1, a2, a3
.endm

.macro body_add
  add a4, a4, a3
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a2, 1000
  li a3, 7
  time_block s0, body_div, N
  time_block s1, body_add, N
  time_block s2, body_rem, N
  check s1, N, 1
  check s0, OD_SPEC_OCC_DIV * N, 2
  check s2, OD_SPEC_OCC_DIV * N, 3
  sub a0, s0, s1
  check a0, (OD_SPEC_OCC_DIV - 1) * N, 4
  .option pop
  pass
