/* Operand sweep of the Q31 and added DSP forms: every pair of 16 operands (lane corners of
 * 32, 16 and 8 bits, Q31 corners and mixed values) through each added custom-1 instruction,
 * the immediate forms at several immediates, MULHR.WQ and MULHRC.WQ, every Q31 x Q15, Q31 x
 * Q31, dot-product and SAD form, plain and saturating, ACC.RND and ACC.EXT.P with each
 * rounding, and the flags after each (read through DSPFLAGS). The scoreboard compares every
 * retired instruction, its GPR result and the CSR reads of the flags, with the reference model;
 * the program checks that every pair ran. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 4
operands:
  .word 0x00000000, 0x00000001, 0xffffffff, 0x7fffffff
  .word 0x80000000, 0x7fff8000, 0x80007fff, 0x7f7f7f7f
  .word 0x80808080, 0xff00ff00, 0x00ff00ff, 0x40000000
  .word 0xc0000000, 0x00004000, 0x0001c000, 0x9e3779b9
operands_end:

/* a0 = result of the XR instruction in rd = a0; folds a0 and the flags into s5 (DSPFLAGS:
 * the accumulators' flags; DSPXV: V of a0, whose Z and N follow its value) */
.macro fold
  xor s5, s5, a0
  csrr t0, OD_CSR_DSPFLAGS
  add s5, s5, t0
  csrr t0, OD_CSR_DSPXV
  add s5, s5, t0
.endm
.macro rr f3, sub
  od_simd \f3, \sub, 10, 11, 12
  fold
.endm
.macro ri f3, sub, imm
  od_simd \f3, \sub, 10, 11, \imm
  fold
.endm
/* custom-0 form into a1, then its low 32 bits and the packed rounded pair of a0 and a1 */
.macro mac f3, sub
  od_mac \f3, \sub, 1, 11, 12
  fold
  acc_ext 10, 1, 0
  fold
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s5, 0
  li s6, 0                   /* pairs run */
  la s2, operands
1:
  la s3, operands
2:
  lw a1, 0(s2)
  lw a2, 0(s3)
  /* custom-1, funct3 100..111 */
  ri 4, 4, 0
  ri 4, 4, 1
  ri 4, 5, 0
  ri 4, 5, 1
  ri 4, 5, 2
  ri 4, 5, 3
  rr 4, 6
  rr 4, 7
  ri 5, 4, 1
  ri 5, 4, 7
  ri 5, 4, 15
  ri 5, 5, 1
  ri 5, 5, 8
  ri 5, 5, 15
  rr 5, 6
  rr 5, 7
  rr 6, 0
  rr 6, 1
  rr 6, 2
  rr 6, 3
  rr 6, 4
  rr 6, 5
  rr 6, 6
  rr 7, 0
  rr 7, 1
  rr 7, 2
  rr 7, 3
  rr 7, 4
  rr 7, 5
  rr 7, 6
  rr 7, 7
  /* custom-0: multiply-high into a GPR */
  mulhr_wq 10, 11, 12, 0
  fold
  mulhr_wq 10, 11, 12, 1
  fold
  /* accumulator forms on a1, which starts from the pair's first operand */
  acc_wlo 1, 11
  mac 4, 0
  mac 4, 1
  mac 4, 2
  mac 4, 3
  mac 4, 4
  mac 4, 5
  mac 4, 6
  mac 4, 7
  mac 5, 0
  mac 5, 1
  mac 5, 2
  mac 5, 3
  mac 5, 4
  mac 5, 5
  mac 5, 6
  mac 5, 7
  mac 6, 0
  mac 6, 1
  mac 6, 2
  mac 6, 3
  mac 6, 4
  mac 6, 5
  mac 6, 6
  mac 7, 0
  mac 7, 1
  mac 7, 2
  mac 7, 3
  mac 7, 4
  mac 7, 5
  mac 7, 6
  /* ACC.RND and ACC.EXT.P of a0 = rs2 operand and a1 */
  acc_wlo 0, 12
  acc_ext_p 10, 0, 16, 1, 1
  fold
  acc_ext_p 10, 0, 16, 2, 1
  fold
  acc_ext_p 10, 0, 15, 0, 0
  fold
  acc_ext_p 10, 0, 1, 2, 0
  fold
  acc_rnd 0, 16, 1
  acc_ext 10, 0, 8
  fold
  acc_wlo 0, 12
  acc_rnd 0, 16, 2
  acc_ext 10, 0, 8
  fold
  acc_wlo 0, 12
  acc_rnd 0, 1, 2
  acc_ext 10, 0, 0
  fold
  addi s6, s6, 1
  addi s3, s3, 4
  la t1, operands_end
  bne s3, t1, 2b
  addi s2, s2, 4
  bne s2, t1, 1b
  check s6, 256, 1
  .option pop
  pass
