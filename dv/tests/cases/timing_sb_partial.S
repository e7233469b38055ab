/* Timing and data: a load partially covered by the store buffer is replayed (timing chapter,
 * "Data hazards and interlocks": the load goes on to W without its data, is flushed there
 * with the instructions after it and refetched from its own pc, in E1 4 cycles after its W;
 * full byte coverage from the youngest matching entries forwards with no stall).
 * A load in E1 in cycle t is at W in t + 2 and in E1 again in t + 6: a replay costs 6 cycles
 * over the same pair with full coverage.
 *   calibration: SW of a word, then LW of that word (full coverage): 2 cycles per block;
 *   SB to one byte of a word, then LW of the word: 2 + 6 cycles per block;
 *   SH to the upper half of a word, then LW of the word: 2 + 6;
 *   SB to byte 1, then LH of bytes 0..1: 2 + 6;
 *   SW of a word, then LH of its upper half (full coverage): 2.
 * The reference model checks every loaded value; the program checks the last ones. */
#include "od_timing.h"

#define N 8

  .data
  .balign 8
buf:
  .word 0x11223344, 0x55667788

  .text
.macro body_sw_lw
  sw a2, 0(s2)
  lw a3, 0(s2)
.endm

.macro body_sb_lw
  sb a4, 1(s2)
  lw a3, 0(s2)
.endm

.macro body_sh_lw
  sh a5, 2(s2)
  lw a3, 0(s2)
.endm

.macro body_sb_lh
  sb a4, 1(s2)
  lh a3, 0(s2)
.endm

.macro body_sw_lh
  sw a2, 0(s2)
  lh a3, 2(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, buf
  li a2, 0x0badf00d
  li a4, 0xa5
  li a5, 0x7e81
  time_block s0, body_sw_lw, N
  check s0, 2 * N, 1
  check a3, 0x0badf00d, 2
  time_block s1, body_sb_lw, N
  check a3, 0x0bada50d, 3
  time_block s3, body_sh_lw, N
  check a3, 0x7e81a50d, 4
  time_block s4, body_sb_lh, N
  check a3, 0xffffa50d, 5
  time_block s5, body_sw_lh, N
  check a3, 0x00000bad, 6
  check s5, 2 * N, 7
  sub a0, s1, s0
  check a0, 6 * N, 8
  sub a0, s3, s0
  check a0, 6 * N, 9
  sub a0, s4, s0
  check a0, 6 * N, 10
  .option pop
  pass
