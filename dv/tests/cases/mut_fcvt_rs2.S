/* FCVT.W.S and FCVT.WU.S read rs1 only: their rs2 field (0 or 1) selects the signed or unsigned
 * form and names no source register (F extension), so an FP result in flight to f0 or f1 does
 * not hold them (timing table: a stall only on a source register). FADD.S to f0 then
 * FCVT.W.S from f4, and FADD.S to f1 then FCVT.WU.S from f4, each cost what the same pair
 * costs with the FADD.S writing f3; with a dependency on f0 or f1 the conversion would stall
 * 2 cycles behind the FADD.S (latency 3 at distance 1). The converted values are checked
 * too. */
#include "od_timing.h"

#define N 4

.macro body_f0_cvt
  fadd.s f0, f4, f5
  fcvt.w.s a1, f4
.endm
.macro body_f1_cvtu
  fadd.s f1, f4, f5
  fcvt.wu.s a2, f4
.endm
.macro body_f3_cvt
  fadd.s f3, f4, f5
  fcvt.w.s a1, f4
.endm

  .text
TEST_BEGIN
  .option push
  .option norvc
  li a3, 0x40e00000  /* 7.0 */
  fmv.w.x f4, a3
  fmv.w.x f5, a3
  /* a first run waits for f4 and f5 from FMV.W.X: not counted */
  time_block s4, body_f3_cvt, N
  time_block s2, body_f0_cvt, N
  time_block s3, body_f1_cvtu, N
  time_block s4, body_f3_cvt, N
  check_eq s2, s4, 1
  check_eq s3, s4, 2
  check a1, 7, 3
  check a2, 7, 4
  .option pop
  pass
