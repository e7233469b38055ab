/* Timing: a correctly predicted taken branch (BTB hit) costs at most one bubble (timing
 * table: "predicted-taken branch or jump, BTB hit: at most 1 bubble").
 * Measured: a two-instruction loop (ADDI; BNEZ back), run once to train the predictor and
 * then for N and 2N iterations; the difference is the cost of N iterations. Calibration:
 * the same two instructions unrolled with a not-taken branch, N and 2N times; each BEQZ
 * pairs with the next block's ADDI, one cycle per block. With at most one bubble per taken
 * branch the loop costs at most one cycle per iteration more than the calibration. */
#include "od_timing.h"

#define N 16

.macro body_unrolled
  addi a1, a1, -1
  beqz a1, never_taken
.endm

  .text
  .balign 8
loop_fn:
1:
  addi a1, a1, -1
  bnez a1, 1b
  ret

never_taken:
  fail 99

TEST_BEGIN
  .option push
  .option norvc
  li a1, N
  call loop_fn               /* train the BTB, the bimodal table and the return stack */
  li a1, N
  call loop_fn
  .balign 8
  li a1, N
  csrr t0, mcycle
  call loop_fn
  csrr t1, mcycle
  sub s2, t1, t0
  .balign 8
  li a1, 2 * N
  csrr t0, mcycle
  call loop_fn
  csrr t1, mcycle
  sub s0, t1, t0
  sub s0, s0, s2             /* N iterations of the loop */
  li a1, 1000
  time_block s1, body_unrolled, N
  check s1, N, 1
  sub a0, s0, s1
  li t2, N + 1
  blt a0, t2, 2f             /* at most one extra cycle per iteration */
  fail 2
2:
  .option pop
  pass
