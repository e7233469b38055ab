/* Timing: back-to-back MACs into one accumulator issue one per cycle (the MAC unit forwards
 * the accumulator from W to E2, so the scoreboard holds nothing back). Block 1: one MAC2.H
 * into a0 per block: N cycles for N blocks. Block 2: MAC2.HQ into a0 paired with an
 * independent ALU instruction: also one cycle per block. Block 3: alternating accumulators:
 * one per cycle. The MAC results are checked against the model by the scoreboard. */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

.macro body_mac
  mac2_h 0, 11, 12
.endm

.macro body_mac_alu
  mac2_hq 0, 11, 12
  addi a5, a5, 1
.endm

.macro body_mac_alt
  mac2_h 0, 11, 12
  mac2_h 1, 11, 12
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x00030002
  li a2, 0x00010004
  acc_clr 0
  acc_clr 1
  time_block s0, body_mac, N
  time_block s1, body_mac_alu, N
  time_block s2, body_mac_alt, N
  check s0, N, 1
  check s1, N, 2
  check s2, 2 * N, 3
  /* a0: 6 * N MAC2.H of 11 and 3 * N MAC2.HQ of 22 */
  acc_ext 10, 0, 0
  check a0, (6 * N * 11 + 3 * N * 22), 4
  .option pop
  pass
