/* Timing: a load's data used by the next instruction costs one stall cycle (timing table:
 * "load to dependent, next cycle: 1 stall"; two cycles later: 0).
 * Measured block: LW a1 then an ADD that reads a1. The ADD cannot pair with its load and
 * waits one cycle; it then pairs with the next block's LW: 2 cycles per block in steady
 * state. Calibration block: LW and an independent ADD, which pair: 1 cycle.
 * Expected difference over N blocks: N * 1 stall. A third block puts one full issue cycle
 * between the load and its use: (LW, ADD), (ADD, ADD), (use, ADD): 3 cycles, no stall. */
#include "od_timing.h"

#define N 16

  .section .data
  .balign 8
word:
  .word 5

.macro body_use
  lw a1, 0(s2)
  add a3, a1, a3
.endm

.macro body_indep
  lw a1, 0(s2)
  add a3, a4, a3
.endm

.macro body_use2
  lw a1, 0(s2)
  add a5, a4, a5
  add a6, a4, a6
  add a7, a4, a7
  add a3, a1, a3
  add t2, a4, t2
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, word
  li a4, 1
  time_block s0, body_use, N
  time_block s1, body_indep, N
  time_block s3, body_use2, N
  check s1, N, 1             /* calibration: LW and ADD pair every cycle */
  sub a0, s0, s1
  check a0, (OD_SPEC_L_LOAD - 1) * N, 2
  /* use two cycles after the load: no stall */
  check s3, 3 * N, 3
  .option pop
  pass
