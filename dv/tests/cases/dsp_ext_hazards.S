/* Pipeline hazards of the Q31 and added DSP forms: back-to-back Q31 multiply-accumulates,
 * ACC.RND and ACC.EXT.P on the accumulator just written (forwarded in E2, both accumulators
 * of the packed extraction), MULHR.WQ results used at distance 1 by a base instruction, by
 * another MULHR.WQ and by a custom-1 instruction, custom-1 results used at once by custom-1
 * and custom-0 instructions, dynamic flags of an E2 writer (MULHR.WQ, ACC.EXT.P) and of an E1
 * writer (SUBUS.B) used by the predicate of the next instruction, and a loop of base ALU
 * instructions paired with ASXS.H. Expected values follow the specification's custom-0 and
 * custom-1 tables and the timing summary; the scoreboard compares every result with the
 * reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPSTAT, zero
  /* Q31 chain into one accumulator */
  li a1, 0x40000000          /* 0.5 */
  li a2, 0x00020001
  od_mac 6, 6, 0, 11, 11     /* MULWW.Q: 0.25 */
  od_mac 6, 4, 0, 11, 11     /* MACWW.Q: 0.5 */
  od_mac 4, 1, 0, 11, 12     /* MACWH.Q: + 2^16 */
  od_mac 5, 0, 0, 11, 12     /* MACWLS.Q: + 2^15 */
  acc_rnd 0, 16, 1           /* 0x4001_8000 to 0x4002_0000 */
  acc_ext 10, 0, 0
  check a0, 0x40020000, 1
  od_mac 7, 4, 0, 11, 11     /* MACWWS.Q: 0.75 + 2^-15 */
  od_mac 7, 4, 0, 11, 11     /* MACWWS.Q: clamps */
  acc_ext 10, 0, 0
  check a0, 0x7fffffff, 2
  /* ACC.EXT.P right after a write of either accumulator */
  li a3, 0x00004000
  li a4, 0x00000001          /* x = 2^14: MACRWL.Q adds 1 */
  acc_clr 0
  acc_clr 1
  od_mac 4, 4, 1, 13, 14     /* a1 = 1 */
  acc_ext_p 10, 0, 0, 0, 1
  check a0, 0x00010000, 3
  od_mac 4, 4, 0, 13, 14     /* a0 = 1 */
  acc_ext_p 10, 0, 0, 0, 1
  check a0, 0x00010001, 4
  od_mac 6, 0, 1, 11, 11     /* DOT4.BUU: a1 += 0x40 * 0x40 */
  od_mac 6, 3, 0, 11, 12     /* SADA.BU: a0 += 0x40 + 1 + 2 */
  acc_ext_p 10, 0, 0, 0, 1
  check a0, 0x10010044, 5
  /* MULHR.WQ results at distance 1 */
  mulhr_wq 10, 11, 11, 0     /* 0.25 */
  addi a0, a0, 1
  check a0, 0x20000001, 6
  mulhr_wq 15, 11, 11, 1
  mulhr_wq 15, 15, 11, 0     /* 0.25 x 0.5 */
  check a5, 0x10000000, 7
  mulhr_wq 16, 11, 11, 0
  od_simd 7, 5, 10, 16, 16   /* PACKHH.H of the product */
  check a0, 0x20002000, 8
  /* custom-1 results at distance 1 */
  li a1, 0x7fff8000
  li a2, 0x00010001
  od_simd 6, 0, 17, 11, 12   /* ASX.H: 0x8000_7fff */
  od_simd 7, 0, 10, 17, 12   /* ADDUS.B: 0x80, 0x01, 0x7f, 0xff (clamped) */
  check a0, 0x80017fff, 9
  li a1, 0x00012345
  li a2, 0x00000003
  acc_clr 2
  od_simd 4, 6, 17, 11, 12   /* NARS.WH: {3, 0x7fff} */
  mac2_h 2, 17, 17           /* a2 = 0x7fff^2 + 3^2 */
  acc_ext 10, 2, 0
  check a0, 0x3fff000a, 10
  /* flags of an E2 writer used by the next predicate, which tests its own destination */
  li a1, 0x80000000
  mulhr_wq 15, 11, 11, 0     /* (-1) x (-1): V(a5) = 1 */
  od_simd 7, 5, 15, 12, 12, 11   /* PACKHH.H a5 under V(a5): executes */
  check a5, 0x00000000, 11
  mulhr_wq 15, 12, 12, 0     /* a5 = 0, V = 0 */
  od_simd 7, 5, 15, 11, 11, 11   /* under V(a5): off */
  check a5, 0, 12
  acc_clr 3
  acc_ext_p 10, 2, 0, 0, 1   /* {sat16(a3) = 0, sat16(a2) = 0x7fff}, V = 1 */
  od_simd 7, 6, 10, 11, 11, 14   /* PACKHL.H under !V: off */
  check a0, 0x00007fff, 13
  acc_ext_p 10, 2, 16, 0, 1  /* {0, 0x3fff}: Z = 0, V = 0 */
  od_simd 7, 6, 10, 11, 11, 14   /* PACKHL.H under !V: executes, {0, 0x8000} */
  check a0, 0x00008000, 14
  /* flags of an E1 writer */
  li a1, 0x00000000
  li a2, 0x00000001
  od_simd 7, 1, 17, 11, 12   /* SUBUS.B: clamps, V = 1, result 0: Z(a7) = 1 */
  od_simd 7, 7, 17, 12, 12, 9    /* PACKLH.H a7 under Z(a7): executes, {0, 1} */
  check a7, 0x00000001, 15
  /* base ALU instructions paired with ASXS.H */
  li t1, 0
  li t2, 8
  li s2, 0
  li s3, 0x00010001
  .balign 8
1:
  addi t1, t1, 1
  od_simd 6, 2, 18, 18, 19   /* ASXS.H: h1 += 1, h0 -= 1 */
  addi t2, t2, -1
  od_simd 6, 4, 20, 18, 19   /* HADD.H of the running value */
  bnez t2, 1b
  check t1, 8, 16
  check s2, 0x0008fff8, 17
  check s4, 0x0004fffc, 18   /* (8 + 1) >> 1, (-8 + 1) >> 1 */
  csrr a0, OD_CSR_DSPSTAT
  check a0, 1, 19
  .option pop
  pass
