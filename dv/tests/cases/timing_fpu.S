/* Timing of the FPU (timing table): every pipelined FP operation has latency 3 (a dependent
 * at distance 1 stalls 2 cycles), FP or integer destination alike; FLW has the load latency
 * 2; independent FP operations issue one per cycle in slot 1; FDIV.S and FSQRT.S hold E1 for
 * 28 cycles, and the instruction paired after them waits with them; their result is read 30
 * cycles after the divide issues (2 cycles after it leaves E1); an FDIV.S paired after a
 * mispredicted branch is cancelled at once (the block costs what the mispredict costs); an
 * FP instruction with dynamic rounding issues 4 cycles after a CSR instruction on frm. Two
 * FPU instructions never pair (one slot), so FMV.W.X and its dependent FADD.S take 4 cycles. */
#include "od_timing.h"

#define N 4

.macro body_fadd_dep
  fadd.s f1, f1, f2
.endm
.macro body_fadd_ind
  fadd.s f3, f4, f5
.endm
.macro body_fma_dep
  fmadd.s f1, f1, f2, f3
.endm
.macro body_fsgnj_dep
  fsgnjx.s f1, f1, f2
.endm
.macro body_fcvt_use
  fcvt.w.s a1, f4
  add a2, a1, a1
.endm
.macro body_fmv_use
  fmv.w.x f6, a3
  fadd.s f7, f6, f6
.endm
.macro body_flw_use
  flw f6, 0(s1)
  fadd.s f7, f6, f6
.endm
.macro body_fdiv
  fdiv.s f8, f9, f10
.endm
.macro body_fsqrt
  fsqrt.s f8, f9
.endm
.macro body_fdiv_addi
  fdiv.s f8, f9, f10
  addi a3, a3, 1
.endm
.macro body_fdiv_dep
  fdiv.s f8, f9, f10
  fadd.s f11, f8, f8
.endm
.macro body_br_fdiv
  .balign 8
  beq zero, zero, 1f
  fdiv.s f8, f9, f10
1:
.endm
.macro body_br_addi
  .balign 8
  beq zero, zero, 1f
  addi a4, a4, 1
1:
.endm
.macro body_frm_dyn
  fsrm a5
  fadd.s f3, f4, f5, dyn
.endm
.macro body_frm_static
  fsrm a5
  fadd.s f3, f4, f5, rne
.endm

  .data
  .balign 8
tdata:
  .word 0x3f800000, 0

  .text
TEST_BEGIN
  .option push
  .option norvc
  la s1, tdata
  li a3, 0x3f800000
  li a5, 0
  fmv.w.x f1, a3
  fmv.w.x f2, a3
  fmv.w.x f3, a3
  fmv.w.x f4, a3
  fmv.w.x f5, a3
  fmv.w.x f9, a3
  fmv.w.x f10, a3
  time_block s2, body_fadd_dep, N
  check s2, 3 * N, 1
  time_block s2, body_fadd_ind, N
  check s2, N, 2
  time_block s2, body_fma_dep, N
  check s2, 3 * N, 3
  time_block s2, body_fsgnj_dep, N
  check s2, 3 * N, 4
  time_block s2, body_fcvt_use, N
  check s2, 3 * N, 5
  time_block s2, body_fmv_use, N
  check s2, 4 * N, 6
  time_block s2, body_flw_use, N
  check s2, 2 * N, 7
  time_block s2, body_fdiv, N
  check s2, OD_SPEC_OCC_FDIV * N, 8
  time_block s2, body_fsqrt, N
  check s2, OD_SPEC_OCC_FDIV * N, 9
  time_block s2, body_fdiv_addi, N
  check s2, OD_SPEC_OCC_FDIV * N, 10
  time_block s2, body_fdiv_dep, N
  check s2, 31 * N, 11
  time_block s2, body_br_fdiv, N
  time_block s3, body_br_addi, N
  check_eq s2, s3, 12
  time_block s2, body_frm_dyn, N
  check s2, 5 * N, 13
  time_block s2, body_frm_static, N
  check s2, 2 * N, 14
  .option pop
  pass
