/* Timing of MULH.WQ: the timing chapter's row "MULH.WQ to GPR consumer" (L = 2, like
 * MULHR.WQ; the row applies when its encoding is enabled, illegal in this release) and its
 * flags to a predicate (L = 2, as MULHR.WQ). Measured blocks, N copies each:
 * - MULH.WQ then a dependent ADD: one stall, 2 cycles per block; with an independent ADD the
 *   two pair: 1 cycle;
 * - MULH.WQ then an instruction predicated on V of the MULH.WQ destination: one stall more
 *   than with a predicate on a static flag (2 cycles per block). */
#include "od_timing.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

#define N 16

.macro body_mulh_use
  mulh_wq 13, 11, 12
  add a4, a3, a4
.endm
.macro body_mulh_indep
  mulh_wq 13, 11, 12
  add a4, a5, a4
.endm
.macro body_mulh_flag
  mulh_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 11
.endm
.macro body_mulh_static
  mulh_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x40000000
  li a2, 0x00030001
  li a3, 1
  li a4, 0
  li a5, 0
  time_block s0, body_mulh_use, N
  time_block s1, body_mulh_indep, N
  check s1, N, 1
  sub a0, s0, s1
  check a0, N, 2
  time_block s0, body_mulh_flag, N
  time_block s1, body_mulh_static, N
  check s1, 2 * N, 3
  sub a0, s0, s1
  check a0, N, 4
  .option pop
  pass
