/* Timing: a mispredicted branch costs exactly 3 cycles (timing table: "mispredict,
 * including a BTB miss on a taken branch: 3"). Every block is a different static branch
 * executed once, so the BTB misses and the front end predicts the fall-through.
 * Measured block: a taken BEQ over one instruction: 1 issue cycle + 3 bubbles.
 * Calibration block: a not-taken BNE and the instruction after it, which pair: 1 cycle.
 * The calibration runs first so that no measured branch is in the BTB when it runs.
 * Expected difference over N blocks: 3 * N. */
#include "od_timing.h"

#define N 8

.macro body_taken
  beq zero, zero, .Ltarget\@
  addi a6, a6, 1             /* skipped */
.Ltarget\@:
.endm

.macro body_not_taken
  bne zero, zero, .Lnever\@
  addi a7, a7, 1
.Lnever\@:
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a6, 0
  li a7, 0
  time_block s1, body_not_taken, N
  time_block s0, body_taken, N
  check a6, 0, 1
  check a7, 3 * N, 2
  check s1, N, 3
  sub a0, s0, s1
  check a0, OD_SPEC_MISPREDICT * N, 4
  .option pop
  pass
