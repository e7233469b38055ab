/* Timing of the per-register dynamic flags (timing table rows "Z, N, V of a GPR to a
 * predicate on that GPR or FGET", "custom-0 Z, N, V of an accumulator to a predicate on that
 * accumulator or FGET" and "custom-2 ... to a predicate on the static flag"). Each block is a
 * producer and a consumer on the producer's flags, measured against the same block with the
 * consumer on an unrelated flag (same pairing, no flag dependence); N copies each:
 * - ALU result to a custom-1 instruction predicated on Z of that register: no stall;
 * - load result to the same: one stall (the GPR's L = 2);
 * - MUL result to the same: one stall;
 * - MAC to FGET of its accumulator's N: one stall (accumulator flags L = 2);
 * - MAC to a MAC predicated on N of the same accumulator: one stall, while the same MAC
 *   chain on a static predicate runs one per cycle;
 * - FGET to an instruction predicated on its static flag: no stall. */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

.macro body_alu_dep
  addi a3, zero, 0
  od_simd 0, 0, 13, 11, 12, 9    /* ADD.H a3 under Z(a3) */
.endm
.macro body_alu_indep
  addi a3, zero, 0
  od_simd 0, 0, 13, 11, 12, 1    /* under f0 */
.endm
.macro body_load_dep
  lw a3, 0(s2)
  od_simd 0, 0, 13, 11, 12, 9
.endm
.macro body_load_indep
  lw a3, 0(s2)
  od_simd 0, 0, 13, 11, 12, 1
.endm
.macro body_mul_dep
  mul a3, a1, a2
  od_simd 0, 0, 13, 11, 12, 12   /* under !Z(a3) */
.endm
.macro body_mul_indep
  mul a3, a1, a2
  od_simd 0, 0, 13, 11, 12, 1
.endm
.macro body_mac_fget_dep
  mac2_h 0, 11, 12
  fget 1, 2, 0, 1                /* f2 = N(a0) */
.endm
.macro body_mac_fget_indep
  mac2_h 0, 11, 12
  fget 1, 2, 1, 1                /* f2 = N(a1): a1 not written */
.endm
.macro body_mac_pred_dep
  mac2_h 0, 11, 12, 13           /* under !N(a0) */
.endm
.macro body_mac_pred_indep
  mac2_h 0, 11, 12, 1            /* under f0 */
.endm
.macro body_fget_use
  fget 0, 3, 14                  /* f3 = Z(a4) */
  od_simd 0, 0, 15, 11, 12, 4    /* under f3 */
.endm
.macro body_fget_indep
  fget 0, 3, 14
  od_simd 0, 0, 15, 11, 12, 5    /* under f4 */
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, od_timing_word
  li a1, 1
  li a2, 2
  li a4, 0
  acc_clr 0
  acc_clr 1
  od_flop 4, 0, 0, 0             /* FSET f0 */
  time_block s0, body_alu_dep, N
  time_block s1, body_alu_indep, N
  check s1, 2 * N, 1
  sub a0, s0, s1
  check a0, 0, 2
  time_block s0, body_load_dep, N
  time_block s1, body_load_indep, N
  sub a0, s0, s1
  check a0, (OD_SPEC_L_LOAD - 1) * N, 3
  time_block s0, body_mul_dep, N
  time_block s1, body_mul_indep, N
  sub a0, s0, s1
  check a0, (OD_SPEC_L_MUL - 1) * N, 4
  time_block s0, body_mac_fget_dep, N
  time_block s1, body_mac_fget_indep, N
  sub a0, s0, s1
  check a0, N, 5
  time_block s0, body_mac_pred_dep, N
  time_block s1, body_mac_pred_indep, N
  check s1, N, 6
  sub a0, s0, s1
  check a0, N, 7
  time_block s0, body_fget_use, N
  time_block s1, body_fget_indep, N
  sub a0, s0, s1
  check a0, 0, 8
  .option pop
  pass

  .section .data
  .balign 4
od_timing_word:
  .word 0
