/* Timing of the Q31 and added DSP forms (timing table rows "ACC.EXT.P, MULHR.WQ, MULHRC.WQ
 * to GPR consumer", "Q31 x Q15 and Q31 x Q31 multiply-accumulate, DOT2.HBL/HBH, DOT4.BUU,
 * SADA.BU, ACC.RND to MAC on the same accumulator", "SIMD second set" and "custom-0 Z, N, V
 * to predicate"). Measured blocks, N copies each:
 * - MULHR.WQ or ACC.EXT.P then a dependent ADD: one stall, 2 cycles per block (the ADD pairs
 *   with the next instruction); with an independent ADD the two pair: 1 cycle;
 * - six added custom-0 forms on one accumulator, each paired with an ALU instruction: one per
 *   cycle, 6 cycles per block (the accumulator forwarded in E2);
 * - five added custom-1 forms, each using the result of the one before, each paired with an
 *   ALU instruction: 5 cycles per block;
 * - MULHR.WQ then an instruction predicated on V of the MULHR.WQ destination (its own
 *   destination, the flag register): one stall more than with a predicate on a static flag
 *   (2 cycles per block);
 * - SUBUS.B then an instruction predicated on Z of the SUBUS.B destination: no stall (2 cycles
 *   per block). */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

/* an ALU instruction, then the instruction given: the two pair */
.macro with_alu insn:vararg
  addi a5, a5, 1
  \insn
.endm

.macro body_mulhr_use
  mulhr_wq 13, 11, 12
  add a4, a3, a4
.endm
.macro body_mulhr_indep
  mulhr_wq 13, 11, 12, 1
  add a4, a5, a4
.endm
.macro body_extp_use
  acc_ext_p 13, 0, 16, 1, 1
  add a4, a3, a4
.endm
.macro body_mac_chain
  with_alu od_mac 6, 4, 0, 11, 12     /* MACWW.Q */
  with_alu od_mac 4, 0, 0, 11, 12     /* MACWL.Q */
  with_alu acc_rnd 0, 8, 2
  with_alu od_mac 7, 1, 0, 11, 12     /* DOT2S.HBL */
  with_alu od_mac 6, 3, 0, 11, 12     /* SADA.BU */
  with_alu od_mac 5, 6, 0, 11, 12     /* MACCWLS.Q */
.endm
.macro body_simd_chain
  with_alu od_simd 6, 2, 18, 18, 19   /* ASXS.H */
  with_alu od_simd 7, 0, 18, 18, 19   /* ADDUS.B */
  with_alu od_simd 5, 4, 18, 18, 1    /* SRARI.H */
  with_alu od_simd 4, 6, 18, 18, 19   /* NARS.WH */
  with_alu od_simd 7, 6, 18, 18, 19   /* PACKHL.H */
.endm
.macro body_flag_use
  mulhr_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 11
.endm
.macro body_flag_static
  mulhr_wq 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 1
.endm
.macro body_simd_flag
  od_simd 7, 1, 13, 11, 12
  od_simd 7, 5, 13, 11, 12, 9
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x40000000
  li a2, 0x00030001
  li a3, 1
  li a4, 0
  li a5, 0
  li s2, 0x12345678
  li s3, 0x00010001
  acc_clr 0
  acc_clr 1
  time_block s0, body_mulhr_use, N
  time_block s1, body_mulhr_indep, N
  check s1, N, 1
  sub a0, s0, s1
  check a0, N, 2
  time_block s0, body_extp_use, N
  check s0, 2 * N, 3
  time_block s0, body_mac_chain, N
  check s0, 6 * N, 4
  time_block s0, body_simd_chain, N
  check s0, 5 * N, 5
  time_block s0, body_flag_use, N
  time_block s1, body_flag_static, N
  check s1, 2 * N, 6
  sub a0, s0, s1
  check a0, N, 7
  time_block s0, body_simd_flag, N
  check s0, 2 * N, 8
  .option pop
  pass
