/* Timing of the per-register flags to a predicate (DSP-extension chapter, section "Branch
 * file", timing; timing chapter, instruction classes): a register's flags are ready for a
 * predicate when its value is ready for an operand, an accumulator's flags have L = 2, and
 * FGET waits exactly as a predicate on its register would. A consumer at distance d stalls
 * max(0, L - d) cycles.
 *
 * Each measured block is: the producer paired with an independent ADDI (issue cycle 0), d - 1
 * pairs of independent ADDIs, then the consumer paired with an ADDI (issue cycle d): d + 1
 * cycles without a stall. The calibration block is the same with the consumer reading the
 * flags of a register the block does not write. The program checks the calibration
 * (N * (d + 1) cycles for N blocks) and the difference, N * max(0, L - d):
 *   ALU (L = 1) and custom-1 (L = 1) to a predicate at d = 1;
 *   LW (L of the timing table's load row) to FGET at d = 1, 2, 3 and to a custom-1
 *   instruction predicated on its destination at d = 1;
 *   MUL (L of the MUL row) to FGET at d = 1, 2, 3;
 *   ACC.EXT (L = 2, "ACC.EXT to GPR consumer") to FGET at d = 1, 2;
 *   MAC2.H to FGET of its accumulator's flags (L = 2) at d = 1, 2, 3, and to a MAC2.H on the
 *   same accumulator predicated on its flags at d = 1. */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16
#define PZ 9
#define X_A1 11
#define X_A3 13
#define X_A4 14
/* latencies of the timing table rows named above */
#define L_ALU 1
#define L_ACC_EXT 2
#define L_ACC_FLAGS 2

/* FGET: f[fd] = flag sub (0 Z, 1 N, 2 V) of x[src]; sub 3..5 of accumulator a[src] */
.macro pr_fget sub, fd, src, p=0
  od_xr 0x5B, 3, \sub, \fd, \src, 0, \p
.endm

/* producers of a3's flags, of a0's flags */
.macro p_alu
  sub a3, a1, a1
.endm
.macro p_simd
  od_simd 0, 0, X_A3, X_A1, X_A1
.endm
.macro p_lw
  lw a3, 0(s2)
.endm
.macro p_mul
  mul a3, a1, a1
.endm
.macro p_ext
  acc_ext X_A3, 1, 0
.endm
.macro p_mac
  mac2_h 0, X_A1, X_A1
.endm
/* consumers: FGET of a3 / of a4, ADD.H predicated on its destination a3 / a4, FGET of a0's
 * flags / of a1's, MAC2.H on a0 / a1 predicated on that accumulator's Z */
.macro c_fget
  pr_fget 0, 0, X_A3
.endm
.macro c_fget_i
  pr_fget 0, 0, X_A4
.endm
.macro c_pred
  od_simd 0, 0, X_A3, X_A1, X_A1, PZ
.endm
.macro c_pred_i
  od_simd 0, 0, X_A4, X_A1, X_A1, PZ
.endm
.macro c_afget
  pr_fget 3, 0, 0
.endm
.macro c_afget_i
  pr_fget 3, 0, 1
.endm
.macro c_amac
  mac2_h 0, X_A1, X_A1, PZ
.endm
.macro c_amac_i
  mac2_h 1, X_A1, X_A1, PZ
.endm

.macro fblk prod, cons, d
  \prod
  addi s3, s3, 1
  .rept (\d) - 1
  addi s4, s4, 1
  addi s5, s5, 1
  .endr
  \cons
  addi s6, s6, 1
.endm

/* time_case prod, cons, d, lat, code: measures the block with cons and with cons_i; checks
 * the calibration (code) and the stall max(0, lat - d) per block (code + 1). */
.macro time_case prod, cons, d, lat, code
  .macro tc_dep_\code
  fblk \prod, \cons, \d
  .endm
  .macro tc_ind_\code
  fblk \prod, \cons\()_i, \d
  .endm
  time_block s8, tc_dep_\code, N
  time_block s9, tc_ind_\code, N
  check s9, N * ((\d) + 1), \code
  sub s10, s8, s9
  .if (\lat) > (\d)
  check s10, N * ((\lat) - (\d)), (\code + 1)
  .else
  check s10, 0, (\code + 1)
  .endif
.endm

  .section .data
  .balign 8
xword:
  .word 0

TEST_BEGIN
  .option push
  .option norvc
  la s2, xword
  li a1, 0x00010001
  li a4, 7
  acc_clr 0
  acc_clr 1
  time_case p_alu, c_fget, 1, L_ALU, 10
  time_case p_simd, c_pred, 1, L_ALU, 12
  time_case p_lw, c_fget, 1, OD_SPEC_L_LOAD, 14
  time_case p_lw, c_fget, 2, OD_SPEC_L_LOAD, 16
  time_case p_lw, c_fget, 3, OD_SPEC_L_LOAD, 18
  time_case p_lw, c_pred, 1, OD_SPEC_L_LOAD, 20
  time_case p_mul, c_fget, 1, OD_SPEC_L_MUL, 22
  time_case p_mul, c_fget, 2, OD_SPEC_L_MUL, 24
  time_case p_mul, c_fget, 3, OD_SPEC_L_MUL, 26
  time_case p_ext, c_fget, 1, L_ACC_EXT, 28
  time_case p_ext, c_fget, 2, L_ACC_EXT, 30
  time_case p_mac, c_afget, 1, L_ACC_FLAGS, 32
  time_case p_mac, c_afget, 2, L_ACC_FLAGS, 34
  time_case p_mac, c_afget, 3, L_ACC_FLAGS, 36
  time_case p_mac, c_amac, 1, L_ACC_FLAGS, 38
  .option pop
  pass
