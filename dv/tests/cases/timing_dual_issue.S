/* Timing: independent ALU instructions issue two per cycle. Measured block: four
 * independent ADDs: 2 cycles. Calibration block: four ADDs of one dependency chain, one per
 * cycle: 4 cycles. Expected over N blocks: measured 2 * N, calibration 4 * N, so the
 * difference is 2 * N. */
#include "od_timing.h"

#define N 16

.macro body_pairs
  add a1, a1, a5
  add a2, a2, a5
  add a3, a3, a5
  add a4, a4, a5
.endm

.macro body_chain
  add a1, a1, a5
  add a1, a1, a5
  add a1, a1, a5
  add a1, a1, a5
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a5, 1
  time_block s0, body_pairs, N
  time_block s1, body_chain, N
  check s0, 2 * N, 1
  check s1, 4 * N, 2
  sub a0, s1, s0
  check a0, 2 * N, 3
  .option pop
  pass
