/* od_dsp_asm.h: assembly macros of the DSP-extension instructions for the directed tests.
 *
 * Each macro writes one instruction of the specification's DSP-extension tables through
 * .insn, in format XR: [31:28] pred, [27:25] sub, [24:20] rs2, [19:15] rs1, [14:12] funct3,
 * [11:7] rd, [6:0] opcode. Register operands are register numbers (x0..x31 as 0..31: a0 = 10,
 * a1 = 11, ..., s2 = 18, t0 = 5, t3 = 28); accumulators, static flags and pointers are given
 * by their index; p is the predicate (0 always, 1..8 f0..f7, 9 Z, 10 N, 11 V, 12 !Z, 13 !N,
 * 14 !V of the instruction's flag register: its GPR or accumulator destination, else the GPR
 * of the rs1 field) and defaults to 0.
 */
#ifndef OD_DSP_ASM_H
#define OD_DSP_ASM_H

.macro od_xr opc, f3, sub, rd, rs1, rs2, p=0
  .insn 4, ((((\p) & 15) << 28) | (((\sub) & 7) << 25) | (((\rs2) & 31) << 20) | \
            (((\rs1) & 31) << 15) | (((\f3) & 7) << 12) | (((\rd) & 31) << 7) | (\opc))
.endm

/* custom-0: MAC unit. od_mac f3 (0 plain, 1 saturating; 4..7 the Q31, dot-product and SAD
 * forms of the specification, odd funct3 saturating), sub (0 MAC2.H, 1 MSU2.H, 2 MUL2.H,
 * 3 MAC2.HQ, 4 MSU2.HQ, 5 MUL2.HQ, 6 DOT4.B, 7 DOT4.BSU), accumulator, rs1, rs2 */
.macro od_mac f3, sub, acc, a, b, p=0
  od_xr 0x0B, \f3, \sub, \acc, \a, \b, \p
.endm
.macro mac2_h acc, a, b, p=0
  od_mac 0, 0, \acc, \a, \b, \p
.endm
.macro mac2_hq acc, a, b, p=0
  od_mac 0, 3, \acc, \a, \b, \p
.endm
.macro acc_clr acc, p=0
  od_xr 0x0B, 2, 0, \acc, 0, 0, \p
.endm
.macro acc_wlo acc, a, p=0
  od_xr 0x0B, 2, 1, \acc, \a, 0, \p
.endm
.macro acc_whi acc, a, p=0
  od_xr 0x0B, 2, 2, \acc, \a, 0, \p
.endm
.macro acc_sra acc, imm, p=0
  od_xr 0x0B, 2, 3, \acc, 0, \imm, \p
.endm
.macro acc_sll acc, imm, p=0
  od_xr 0x0B, 2, 4, \acc, 0, \imm, \p
.endm
.macro acc_add acc, src, p=0
  od_xr 0x0B, 2, 5, \acc, \src, 0, \p
.endm
/* ACC.EXT: GPR rd = extract(acc src) >>> shift, rnd 0 truncate, 1 two's complement,
 * 2 convergent; sat 0/1; half 0 = 32-bit result, 1 = 16-bit result */
.macro acc_ext rd, src, shift, rnd=0, sat=0, half=0, p=0
  od_xr 0x0B, 3, \half, \rd, \shift, ((\rnd << 3) | (\sat << 2) | \src), \p
.endm

/* ACC.RND: acc = rnd(acc, s, mode) << s, mode 0 truncate, 1 two's complement, 2 convergent */
.macro acc_rnd acc, s, mode, p=0
  od_xr 0x0B, 2, 6, \acc, \mode, \s, \p
.endm
/* ACC.EXT.P: GPR rd = {extract16(a[k + 1]), extract16(a[k])}, k = 0 or 2 */
.macro acc_ext_p rd, k, shift, rnd=0, sat=0, p=0
  od_xr 0x0B, 3, 2, \rd, \shift, ((\rnd << 3) | (\sat << 2) | \k), \p
.endm
/* MULHR.WQ (conv 0) and MULHRC.WQ (conv 1): rounded, saturated Q31 multiply-high */
.macro mulhr_wq rd, a, b, conv=0, p=0
  od_xr 0x0B, 3, (3 + \conv), \rd, \a, \b, \p
.endm
/* Fails with code unless the dynamic flags Z, N, V of GPR r (acc = 0, default a0) or of
 * accumulator r (acc = 1) are z, n, v: FGET into f5, f6, f7 (overwritten; scratch t5, t6). */
.macro check_znv z, n, v, code, r=10, acc=0
  fget 0, 5, \r, \acc
  fget 1, 6, \r, \acc
  fget 2, 7, \r, \acc
  csrr t5, OD_CSR_DSPFLAGS
  andi t5, t5, 0xe0
  check t5, ((\v << 7) | (\n << 6) | (\z << 5)), \code
.endm

/* custom-1: packed SIMD and saturating ALU: funct3, sub, rd, rs1, rs2 (or immediate) */
.macro od_simd f3, sub, rd, a, b, p=0
  od_xr 0x2B, \f3, \sub, \rd, \a, \b, \p
.endm

/* custom-2: branch file. cmp/cmpi cond (0 EQ, 1 NE, 2 LT, 3 GE, 4 LTU, 5 GEU, 6 TST);
 * od_flop sub (0 FAND, 1 FOR, 2 FXOR, 3 FNOT, 4 FSET, 5 FCLR) */
.macro cmp cond, fd, a, b, p=0
  od_xr 0x5B, 0, \cond, \fd, \a, \b, \p
.endm
.macro cmpi cond, fd, a, imm, p=0
  od_xr 0x5B, 1, \cond, \fd, \a, \imm, \p
.endm
.macro od_flop sub, fd, fa, fb, p=0
  od_xr 0x5B, 2, \sub, \fd, \fa, \fb, \p
.endm
/* FGET: f[fd] = flag kind (0 Z, 1 N, 2 V) of GPR r (acc=0) or of accumulator r (acc=1) */
.macro fget kind, fd, r, acc=0, p=0
  od_xr 0x5B, 3, (\kind + 3 * \acc), \fd, \r, 0, \p
.endm

/* custom-3: pointer accesses. amode 0 [p], 1 [p] then p += m, 2 p += m then [p],
 * 3 [p + rs2] (loads only) */
.macro plw rd, ptr, amode, idx=0, p=0
  od_xr 0x7B, 0, \amode, \rd, \ptr, \idx, \p
.endm
.macro plh rd, ptr, amode, idx=0, p=0
  od_xr 0x7B, 1, \amode, \rd, \ptr, \idx, \p
.endm
.macro psw ptr, v, amode, p=0
  od_xr 0x7B, 2, \amode, \ptr, 0, \v, \p
.endm
.macro psh ptr, v, amode, p=0
  od_xr 0x7B, 3, \amode, \ptr, 0, \v, \p
.endm
/* dual X/Y load: rdx = [p(xp)], rdy = [p(4 + yp)]; post: bit 0 X, bit 1 Y post-modify */
.macro plxy rdx, rdy, xp, yp, post, p=0
  od_xr 0x7B, 4, \post, \rdx, ((\yp << 2) | \xp), \rdy, \p
.endm
.macro pset ptr, a, p=0
  od_xr 0x7B, 5, 0, \ptr, \a, 0, \p
.endm
.macro mset ptr, a, p=0
  od_xr 0x7B, 5, 1, \ptr, \a, 0, \p
.endm
.macro bset ptr, a, p=0
  od_xr 0x7B, 5, 2, \ptr, \a, 0, \p
.endm
.macro lset ptr, a, p=0
  od_xr 0x7B, 5, 3, \ptr, \a, 0, \p
.endm
.macro pmode ptr, a, p=0
  od_xr 0x7B, 5, 4, \ptr, \a, 0, \p
.endm
.macro pget rd, ptr, p=0
  od_xr 0x7B, 5, 5, \rd, \ptr, 0, \p
.endm
/* PGET of a field: 0 p, 1 m, 2 b, 3 l, 4 mode */
.macro pgetf rd, ptr, field, p=0
  od_xr 0x7B, 5, 5, \rd, \ptr, \field, \p
.endm

/* Trap handler at label: records mcause in s11 and resumes after the trapping (32-bit)
 * instruction (scratch s10). */
.macro od_skip_handler label
\label:
  csrr s11, mcause
  csrr s10, mepc
  addi s10, s10, 4
  csrw mepc, s10
  mret
.endm
/* The XR instruction (opc, f3, sub, rd, rs1, rs2, p) must trap with cause 2 and leave a0
 * (with od_skip_handler as the trap handler) */
.macro illegal_xr opc, f3, sub, rd, rs1, rs2, p, code
  li s11, 0
  li a0, 0x1234
  od_xr \opc, \f3, \sub, \rd, \rs1, \rs2, \p
  check s11, 2, \code
  check a0, 0x1234, (\code + 100)
.endm

#endif
