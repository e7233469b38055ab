/* Timing: an ALU result is used by the next instruction with no stall (timing table:
 * "ALU to dependent ALU, next cycle: 0 stall").
 * Measured block: two dependent ADDs; they cannot pair, so with no stall each takes one
 * issue cycle: 2 cycles. Calibration block: two independent ADDs, which pair: 1 cycle.
 * Expected difference over N blocks: N * (2 + 2 * 0 stalls - 1) = N. */
#include "od_timing.h"

#define N 16

.macro body_dep
  add a1, a1, a2
  add a1, a1, a2
.endm

.macro body_indep
  add a1, a1, a2
  add a3, a3, a2
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a2, 1
  time_block s0, body_dep, N
  time_block s1, body_indep, N
  sub a0, s0, s1
  check s1, N, 1             /* calibration: one pair per cycle */
  check a0, N, 2
  .option pop
  pass
