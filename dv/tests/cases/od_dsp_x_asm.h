/* od_dsp_x_asm.h: assembly macros of the extended custom-0 operations (DSP extension chapter,
 * section "Extended custom-0 operations") for the directed tests, over od_xr of od_dsp_asm.h,
 * and the accumulator checks of their programs.
 *
 * xop = rd[4:2] of an accumulate form: the register number rd is 4 * xop + k for accumulator
 * ak. Register operands are register numbers as in od_dsp_asm.h; p is the predicate.
 */
#ifndef OD_DSP_X_ASM_H
#define OD_DSP_X_ASM_H

/* xop values of the groups (the section's table) */
#define XOP_CPLX 1  /* complex Q15 MAC into an accumulator pair */
#define XOP_RND 2   /* Q31 x Q31 rounded */
#define XOP_EXACT 3 /* exact-rule forms */
#define XOP_DUAL 4  /* dual-lane, exchanged and difference MACs */
#define XOP_ETSI 5  /* ETSI-compatible Q15 forms */

/* custom-0 accumulate form f3, sub with xop into accumulator acc (0..3) */
.macro od_macx f3, sub, xop, acc, a, b, p=0
  od_xr 0x0B, \f3, \sub, ((\xop) * 4 + (\acc)), \a, \b, \p
.endm
/* MULH.WQ: GPR rd = sat_32(floor(rs1 * rs2 / 2^31)) (funct3 011 sub 5) */
.macro mulh_wq rd, a, b, p=0
  od_xr 0x0B, 3, 5, \rd, \a, \b, \p
.endm
/* CMULR.HQ (conj 0), CMULRJ.HQ (conj 1): packed complex product, rounded and saturated */
.macro cmulr_hq rd, a, b, conj=0, p=0
  od_xr 0x0B, 3, (6 + \conj), \rd, \a, \b, \p
.endm
/* ACC.NORM: GPR rd = redundant sign bits of accumulator k (funct3 010 sub 7, rs1-field 0) */
.macro acc_norm rd, k, p=0
  od_xr 0x0B, 2, 7, \rd, 0, \k, \p
.endm
/* ACC.EXTV: GPR rd = accumulator k shifted by sext(x[rs][5:0]), rnd, sat as ACC.EXT */
.macro acc_extv rd, k, rs, rnd=0, sat=0, p=0
  od_xr 0x0B, 2, 7, \rd, \rs, (((\rnd) << 3) | ((\sat) << 2) | (\k)), \p
.endm

/* accumulator acc = {hi[7:0], lo} (scratch t0) */
.macro xset_acc acc, lo, hi
  li t0, \lo
  acc_wlo \acc, 5
  li t0, \hi
  acc_whi \acc, 5
.endm
/* Fails with code unless accumulator acc holds the 40-bit value {hi8, lo}: bits [31:0] and
 * bits [39:8] through ACC.EXT (a0 overwritten); code + 1 for the upper bits. */
.macro xcheck_acc acc, hi8, lo, code
  acc_ext 10, \acc, 0
  check a0, \lo, \code
  acc_ext 10, \acc, 8
  check a0, ((((\hi8) & 0xff) << 24) | (((\lo) >> 8) & 0xffffff)), (\code + 1)
.endm

/* Start of a program of these forms: the trap handler of illegal_xr (od_skip_handler) as
 * mtvec, DSPSTAT.SV cleared, 32-bit encodings only; xtest_end passes. */
.macro xtest_begin
  .text
  .balign 4
od_skip_handler xtest_handler
TEST_BEGIN
  .option push
  .option norvc
  la t0, xtest_handler
  csrw mtvec, t0
  csrw OD_CSR_DSPSTAT, zero
.endm
.macro xtest_end
  .option pop
  pass
.endm

#endif
