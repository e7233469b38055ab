/* MULH.WQ (custom-0 funct3 011 sub 5, DSP extension chapter, section "Extended custom-0
 * operations"): GPR rd = sat_32(floor(rs1 * rs2 / 2^31)) on the exact 64-bit product P, at
 * the corner table's operands, the one saturating case with V, a dependent at d = 1, a write
 * into x0 (no V), and a false and a true predicate. Expected values are worked out in the
 * comments; the scoreboard compares every retired instruction with the reference model. The
 * chapter builds MULH.WQ in the MAC unit but decodes its encoding as illegal in this
 * release. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

xtest_begin
  li s2, 0x7fffffff
  li s3, 0x80000000
  li s4, 0xffffffff
  li s5, 0x00000001
  li s6, 0x40000000
  li s7, 0xc0000000
  li s8, 0x00000003
  /* 0x1234_5678 x 0x9ABC_DEF0: P = 0xF8CC_93D6_242D_2080, P >> 31 = 0xF199_27AC (low 32) */
  li s10, 0x12345678
  li s11, 0x9abcdef0
  /* ---- MULH.WQ: GPR rd = sat_32(floor(P / 2^31)) */
  mulh_wq 10, 18, 18         /* (2^31 - 1)^2: 0x7FFF_FFFE */
  check a0, 0x7ffffffe, 115
  check_znv 0, 0, 0, 116
  mulh_wq 10, 19, 19         /* 2^62 / 2^31 = 2^31 saturates: 0x7FFF_FFFF, V = 1 */
  check a0, 0x7fffffff, 117
  check_znv 0, 0, 1, 118
  mulh_wq 10, 20, 21         /* floor(-2^-31) = -1 */
  check a0, 0xffffffff, 119
  check_znv 0, 1, 0, 120
  mulh_wq 10, 23, 21         /* tie -2^30: floor(-1/2) = -1 */
  check a0, 0xffffffff, 121
  mulh_wq 10, 22, 24         /* 3 * 2^30: 1 */
  check a0, 1, 122
  mulh_wq 10, 19, 18         /* -2^31 + 1 */
  check a0, 0x80000001, 123
  mulh_wq 10, 26, 27         /* 0xF199_27AC */
  check a0, 0xf19927ac, 124
  /* dependent at d = 1 (L = 2): a1 = (2^31 - 2) + 1 */
  mulh_wq 10, 18, 18
  addi a1, a0, 1
  check a1, 0x7fffffff, 125
  /* into x0: no write, and no V (DSPSTAT.SV, cleared, stays 0) */
  csrw OD_CSR_DSPSTAT, zero
  mulh_wq 0, 19, 19
  csrr t1, OD_CSR_DSPSTAT
  check t1, 0, 126

  /* a false predicate (FCLR f0, predicate 1): a0 and its V kept; a true one (f1 set) */
  od_flop 5, 0, 0, 0
  li a0, 0x5555
  mulh_wq 10, 19, 19, 1
  check a0, 0x5555, 130
  check_znv 0, 0, 0, 131
  od_flop 4, 1, 0, 0
  mulh_wq 10, 19, 19, 2
  check a0, 0x7fffffff, 132
  check_znv 0, 0, 1, 133
xtest_end
