/* od_dsp.h: C intrinsics of the Omaha-DSP extension instructions.
 *
 * One macro per instruction of the specification's DSP-extension tables (custom-0 MAC unit,
 * custom-1 packed SIMD and saturating ALU, custom-2 branch file, custom-3 address generation,
 * hardware loops and loop buffer), written through the assembler's .insn directive so that no
 * toolchain change is needed. Format XR: [31:28] pred, [27:25] sub, [24:20] rs2, [19:15] rs1,
 * [14:12] funct3, [11:7] rd, [6:0] opcode; .insn r takes funct7 = {pred, sub} and .insn i takes
 * imm12 = {pred, sub, rs2 field}.
 *
 * Every macro NAME has a predicated form NAME_P(pred, ...). A macro that returns a register
 * value takes, in its predicated form, the value to return when the predicate is false (the
 * register then keeps it, as the instruction retires without effect).
 *
 * Arguments that the encoding holds in a register field as a number (accumulator, static flag,
 * pointer register, loop index, the ACC.EXT shift) must be decimal literals or macros that
 * expand to one, because they become register names of the .insn directive. Immediates in the
 * rs2 field and the predicate are constant expressions.
 *
 * Every macro is a volatile asm: extension instructions update the branch file's dynamic flags
 * and the accumulators, which the compiler does not see.
 *
 * A register operand that a form leaves unused is passed as the constant 0 with the "rJ"
 * constraint and the %z modifier, so that its field encodes x0 (an unused field must be zero,
 * or the instruction is illegal) whatever register the compiler has free.
 */
#ifndef OD_DSP_H
#define OD_DSP_H

/* Predicates (instr[31:28]). Z, N, V test the flags of the instruction's flag register: its
 * GPR or accumulator destination, else the GPR of the rs1 field (FGET: the register it reads).
 * A predicate on another register's flags goes through FGET into a static flag. */
#define OD_PRED_ALWAYS 0
#define OD_PRED_F(n) (1 + (n)) /* static flag fn set, n = 0..7 */
#define OD_PRED_Z 9
#define OD_PRED_N 10
#define OD_PRED_V 11
#define OD_PRED_NZ 12
#define OD_PRED_NN 13
#define OD_PRED_NV 14

/* ACC.EXT rounding (rnd field) */
#define OD_RND_TRUNC 0
#define OD_RND_TC 1   /* two's-complement: add 2^(shift-1) before the shift */
#define OD_RND_CONV 2 /* convergent: round half to even */

/* Pointer fields read by PGET (rs2 field) */
#define OD_PF_P 0
#define OD_PF_M 1
#define OD_PF_B 2
#define OD_PF_L 3
#define OD_PF_MODE 4

/* Pointer modes (PMODE) */
#define OD_PMODE_LINEAR 0
#define OD_PMODE_MODULO 1
#define OD_PMODE_BITREV 2

/* Custom opcodes */
#define OD_OPC_MAC 0x0B
#define OD_OPC_SIMD 0x2B
#define OD_OPC_FLAG 0x5B
#define OD_OPC_AGU 0x7B

#ifndef __ASSEMBLER__
#include <stdint.h>

#define OD_DSP_STR_(x) #x
#define OD_DSP_STR(x) OD_DSP_STR_(x)
#define OD_XREG(n) "x" OD_DSP_STR(n)

/* funct7 of .insn r and the signed imm12 of .insn i */
#define OD_F7(pred, sub) ((((pred) & 15) << 3) | ((sub) & 7))
#define OD_IMM12(pred, sub, f5) \
  (((((pred) & 15) << 8 | ((sub) & 7) << 5 | ((f5) & 31)) ^ 0x800) - 0x800)

/* ------------------------------------------------------------------------------------------
 * Generic forms
 * ------------------------------------------------------------------------------------------ */
/* GPR rd = op(GPR rs1, GPR rs2) */
#define OD__RRR(opc, f3, sub, pred, old, a, b)                                      \
  ({                                                                                \
    uint32_t od_r_ = (uint32_t)(old);                                               \
    __asm__ volatile(".insn r %3, %4, %5, %0, %1, %2"                               \
                     : "+r"(od_r_)                                                  \
                     : "r"((uint32_t)(a)), "r"((uint32_t)(b)), "i"(opc), "i"(f3),   \
                       "i"(OD_F7(pred, sub)));                                      \
    od_r_;                                                                          \
  })
/* GPR rd = op(GPR rs1, immediate in the rs2 field) */
#define OD__RRI(opc, f3, sub, pred, old, a, imm)                                    \
  ({                                                                                \
    uint32_t od_r_ = (uint32_t)(old);                                               \
    __asm__ volatile(".insn i %2, %3, %0, %1, %4"                                   \
                     : "+r"(od_r_)                                                  \
                     : "r"((uint32_t)(a)), "i"(opc), "i"(f3),                       \
                       "i"(OD_IMM12(pred, sub, imm)));                              \
    od_r_;                                                                          \
  })
/* numbered rd field (accumulator, flag, pointer), GPR rs1, GPR rs2 */
#define OD__NRR(opc, f3, sub, pred, n, a, b)                                        \
  __asm__ volatile(".insn r %2, %3, %4, " OD_XREG(n) ", %0, %z1"                    \
                   :                                                                \
                   : "r"((uint32_t)(a)), "rJ"((uint32_t)(b)), "i"(opc), "i"(f3),    \
                     "i"(OD_F7(pred, sub)))
/* numbered rd field, GPR rs1, immediate in the rs2 field */
#define OD__NRI(opc, f3, sub, pred, n, a, imm)                                      \
  __asm__ volatile(".insn i %1, %2, " OD_XREG(n) ", %0, %3"                         \
                   :                                                                \
                   : "r"((uint32_t)(a)), "i"(opc), "i"(f3), "i"(OD_IMM12(pred, sub, imm)))
/* numbered rd, rs1 and rs2 fields */
#define OD__NNN(opc, f3, sub, pred, n, n1, n2)                                        \
  __asm__ volatile(".insn r %0, %1, %2, " OD_XREG(n) ", " OD_XREG(n1) ", " OD_XREG(n2) \
                   :                                                                  \
                   : "i"(opc), "i"(f3), "i"(OD_F7(pred, sub)))
/* GPR rd = op(numbered rs1 field, GPR rs2) */
#define OD__RNR(opc, f3, sub, pred, old, n1, b)                                     \
  ({                                                                                \
    uint32_t od_r_ = (uint32_t)(old);                                               \
    __asm__ volatile(".insn r %2, %3, %4, %0, " OD_XREG(n1) ", %z1"                 \
                     : "+r"(od_r_)                                                  \
                     : "rJ"((uint32_t)(b)), "i"(opc), "i"(f3), "i"(OD_F7(pred, sub)) \
                     : "memory");                                                   \
    od_r_;                                                                          \
  })
/* GPR rd = op(numbered rs1 field, numbered rs2 field) */
#define OD__RNN(opc, f3, sub, pred, old, n1, n2)                                    \
  ({                                                                                \
    uint32_t od_r_ = (uint32_t)(old);                                               \
    __asm__ volatile(".insn r %1, %2, %3, %0, " OD_XREG(n1) ", " OD_XREG(n2)       \
                     : "+r"(od_r_)                                                  \
                     : "i"(opc), "i"(f3), "i"(OD_F7(pred, sub)));                   \
    od_r_;                                                                          \
  })
/* numbered rd field, GPR rs1, rs2 field 0 */
#define OD__NR0(opc, f3, sub, pred, n, a)                                           \
  __asm__ volatile(".insn r %1, %2, %3, " OD_XREG(n) ", %0, x0"                     \
                   :                                                                \
                   : "r"((uint32_t)(a)), "i"(opc), "i"(f3), "i"(OD_F7(pred, sub)))
/* GPR rd = op(numbered rs1 field, immediate in the rs2 field) */
#define OD__RNI(opc, f3, sub, pred, old, n1, imm)                                   \
  ({                                                                                \
    uint32_t od_r_ = (uint32_t)(old);                                               \
    __asm__ volatile(".insn i %1, %2, %0, " OD_XREG(n1) ", %3"                      \
                     : "+r"(od_r_)                                                  \
                     : "i"(opc), "i"(f3), "i"(OD_IMM12(pred, sub, imm)));           \
    od_r_;                                                                          \
  })

/* ------------------------------------------------------------------------------------------
 * custom-0: MAC unit (acc = accumulator a0..a3, a literal 0..3)
 * ------------------------------------------------------------------------------------------ */
#define OD_MAC2_H_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 0, p, acc, a, b)
#define OD_MSU2_H_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 1, p, acc, a, b)
#define OD_MUL2_H_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 2, p, acc, a, b)
#define OD_MAC2_HQ_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 3, p, acc, a, b)
#define OD_MSU2_HQ_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 4, p, acc, a, b)
#define OD_MUL2_HQ_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 5, p, acc, a, b)
#define OD_DOT4_B_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 6, p, acc, a, b)
#define OD_DOT4_BSU_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 0, 7, p, acc, a, b)
/* saturating accumulate into the 32-bit signed range (funct3 001) */
#define OD_MAC2_H_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 0, p, acc, a, b)
#define OD_MSU2_H_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 1, p, acc, a, b)
#define OD_MUL2_H_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 2, p, acc, a, b)
#define OD_MAC2_HQ_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 3, p, acc, a, b)
#define OD_MSU2_HQ_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 4, p, acc, a, b)
#define OD_MUL2_HQ_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 5, p, acc, a, b)
#define OD_DOT4_B_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 6, p, acc, a, b)
#define OD_DOT4_BSU_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 1, 7, p, acc, a, b)
/* accumulator operations (funct3 010) */
#define OD_ACC_CLR_P(p, acc) OD__NNN(OD_OPC_MAC, 2, 0, p, acc, 0, 0)
#define OD_ACC_WLO_P(p, acc, a) OD__NRR(OD_OPC_MAC, 2, 1, p, acc, a, 0)
#define OD_ACC_WHI_P(p, acc, a) OD__NRR(OD_OPC_MAC, 2, 2, p, acc, a, 0)
#define OD_ACC_SRA_P(p, acc, imm) OD__NNI_ACC(p, 3, acc, imm)
#define OD_ACC_SLL_P(p, acc, imm) OD__NNI_ACC(p, 4, acc, imm)
#define OD_ACC_ADD_P(p, acc, src) OD__NNN(OD_OPC_MAC, 2, 5, p, acc, src, 0)
#define OD__NNI_ACC(p, sub, acc, imm)                                      \
  __asm__ volatile(".insn i %0, 2, " OD_XREG(acc) ", x0, %1"              \
                   :                                                      \
                   : "i"(OD_OPC_MAC), "i"(OD_IMM12(p, sub, imm)))
/* ACC.EXT (funct3 011): GPR = extract(acc[src]); shift a literal 0..31, rnd OD_RND_*,
 * sat 0/1; _W gives a 32-bit result, _H a 16-bit one sign-extended */
#define OD_ACC_EXT_CODE(src, rnd, sat) ((((rnd) & 3) << 3) | (((sat) & 1) << 2) | ((src) & 3))
#define OD_ACC_EXT_W_P(p, old, src, shift, rnd, sat) \
  OD__RNI(OD_OPC_MAC, 3, 0, p, old, shift, OD_ACC_EXT_CODE(src, rnd, sat))
#define OD_ACC_EXT_H_P(p, old, src, shift, rnd, sat) \
  OD__RNI(OD_OPC_MAC, 3, 1, p, old, shift, OD_ACC_EXT_CODE(src, rnd, sat))

/* Q31 x Q15 multiply-accumulate (funct3 100, saturating 101): rs2.h0 (_WL) or rs2.h1 (_WH);
 * MACR rounds the product with two's-complement rounding, MACC with convergent rounding */
#define OD_MACWL_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 0, p, acc, a, b)
#define OD_MACWH_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 1, p, acc, a, b)
#define OD_MSUWL_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 2, p, acc, a, b)
#define OD_MSUWH_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 3, p, acc, a, b)
#define OD_MACRWL_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 4, p, acc, a, b)
#define OD_MACRWH_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 5, p, acc, a, b)
#define OD_MACCWL_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 6, p, acc, a, b)
#define OD_MACCWH_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 4, 7, p, acc, a, b)
#define OD_MACWL_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 0, p, acc, a, b)
#define OD_MACWH_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 1, p, acc, a, b)
#define OD_MSUWL_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 2, p, acc, a, b)
#define OD_MSUWH_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 3, p, acc, a, b)
#define OD_MACRWL_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 4, p, acc, a, b)
#define OD_MACRWH_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 5, p, acc, a, b)
#define OD_MACCWL_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 6, p, acc, a, b)
#define OD_MACCWH_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 5, 7, p, acc, a, b)
/* dot products, SAD, Q31 x Q31 (funct3 110, saturating 111) */
#define OD_DOT4_BUU_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 0, p, acc, a, b)
#define OD_DOT2_HBL_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 1, p, acc, a, b)
#define OD_DOT2_HBH_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 2, p, acc, a, b)
#define OD_SADA_BU_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 3, p, acc, a, b)
#define OD_MACWW_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 4, p, acc, a, b)
#define OD_MSUWW_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 5, p, acc, a, b)
#define OD_MULWW_Q_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 6, 6, p, acc, a, b)
#define OD_DOT4_BUU_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 0, p, acc, a, b)
#define OD_DOT2_HBL_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 1, p, acc, a, b)
#define OD_DOT2_HBH_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 2, p, acc, a, b)
#define OD_SADA_BU_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 3, p, acc, a, b)
#define OD_MACWW_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 4, p, acc, a, b)
#define OD_MSUWW_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 5, p, acc, a, b)
#define OD_MULWW_Q_SAT_P(p, acc, a, b) OD__NRR(OD_OPC_MAC, 7, 6, p, acc, a, b)
/* ACC.RND: acc = round(acc) to a multiple of 2^shift, guard bits kept; rnd a literal
 * OD_RND_* value (it is the rs1 field), shift 0..31 */
#define OD_ACC_RND_P(p, acc, shift, rnd)                                             \
  __asm__ volatile(".insn i %0, 2, " OD_XREG(acc) ", " OD_XREG(rnd) ", %1"           \
                   :                                                                 \
                   : "i"(OD_OPC_MAC), "i"(OD_IMM12(p, 6, shift)))
/* ACC.EXT.P: GPR = {extract16(acc[src + 1]), extract16(acc[src])}, src 0 or 2 */
#define OD_ACC_EXT_P_P(p, old, src, shift, rnd, sat) \
  OD__RNI(OD_OPC_MAC, 3, 2, p, old, shift, OD_ACC_EXT_CODE(src, rnd, sat))
/* Q31 multiply-high into a GPR, rounded and saturated */
#define OD_MULHR_WQ_P(p, old, a, b) OD__RRR(OD_OPC_MAC, 3, 3, p, old, a, b)
#define OD_MULHRC_WQ_P(p, old, a, b) OD__RRR(OD_OPC_MAC, 3, 4, p, old, a, b)

#define OD_MAC2_H(acc, a, b) OD_MAC2_H_P(0, acc, a, b)
#define OD_MSU2_H(acc, a, b) OD_MSU2_H_P(0, acc, a, b)
#define OD_MUL2_H(acc, a, b) OD_MUL2_H_P(0, acc, a, b)
#define OD_MAC2_HQ(acc, a, b) OD_MAC2_HQ_P(0, acc, a, b)
#define OD_MSU2_HQ(acc, a, b) OD_MSU2_HQ_P(0, acc, a, b)
#define OD_MUL2_HQ(acc, a, b) OD_MUL2_HQ_P(0, acc, a, b)
#define OD_DOT4_B(acc, a, b) OD_DOT4_B_P(0, acc, a, b)
#define OD_DOT4_BSU(acc, a, b) OD_DOT4_BSU_P(0, acc, a, b)
#define OD_MAC2_H_SAT(acc, a, b) OD_MAC2_H_SAT_P(0, acc, a, b)
#define OD_MSU2_H_SAT(acc, a, b) OD_MSU2_H_SAT_P(0, acc, a, b)
#define OD_MUL2_H_SAT(acc, a, b) OD_MUL2_H_SAT_P(0, acc, a, b)
#define OD_MAC2_HQ_SAT(acc, a, b) OD_MAC2_HQ_SAT_P(0, acc, a, b)
#define OD_MSU2_HQ_SAT(acc, a, b) OD_MSU2_HQ_SAT_P(0, acc, a, b)
#define OD_MUL2_HQ_SAT(acc, a, b) OD_MUL2_HQ_SAT_P(0, acc, a, b)
#define OD_DOT4_B_SAT(acc, a, b) OD_DOT4_B_SAT_P(0, acc, a, b)
#define OD_DOT4_BSU_SAT(acc, a, b) OD_DOT4_BSU_SAT_P(0, acc, a, b)
#define OD_ACC_CLR(acc) OD_ACC_CLR_P(0, acc)
#define OD_ACC_WLO(acc, a) OD_ACC_WLO_P(0, acc, a)
#define OD_ACC_WHI(acc, a) OD_ACC_WHI_P(0, acc, a)
#define OD_ACC_SRA(acc, imm) OD_ACC_SRA_P(0, acc, imm)
#define OD_ACC_SLL(acc, imm) OD_ACC_SLL_P(0, acc, imm)
#define OD_ACC_ADD(acc, src) OD_ACC_ADD_P(0, acc, src)
#define OD_ACC_EXT_W(src, shift, rnd, sat) OD_ACC_EXT_W_P(0, 0, src, shift, rnd, sat)
#define OD_ACC_EXT_H(src, shift, rnd, sat) OD_ACC_EXT_H_P(0, 0, src, shift, rnd, sat)
#define OD_MACWL_Q(acc, a, b) OD_MACWL_Q_P(0, acc, a, b)
#define OD_MACWL_Q_SAT(acc, a, b) OD_MACWL_Q_SAT_P(0, acc, a, b)
#define OD_MACWH_Q(acc, a, b) OD_MACWH_Q_P(0, acc, a, b)
#define OD_MACWH_Q_SAT(acc, a, b) OD_MACWH_Q_SAT_P(0, acc, a, b)
#define OD_MSUWL_Q(acc, a, b) OD_MSUWL_Q_P(0, acc, a, b)
#define OD_MSUWL_Q_SAT(acc, a, b) OD_MSUWL_Q_SAT_P(0, acc, a, b)
#define OD_MSUWH_Q(acc, a, b) OD_MSUWH_Q_P(0, acc, a, b)
#define OD_MSUWH_Q_SAT(acc, a, b) OD_MSUWH_Q_SAT_P(0, acc, a, b)
#define OD_MACRWL_Q(acc, a, b) OD_MACRWL_Q_P(0, acc, a, b)
#define OD_MACRWL_Q_SAT(acc, a, b) OD_MACRWL_Q_SAT_P(0, acc, a, b)
#define OD_MACRWH_Q(acc, a, b) OD_MACRWH_Q_P(0, acc, a, b)
#define OD_MACRWH_Q_SAT(acc, a, b) OD_MACRWH_Q_SAT_P(0, acc, a, b)
#define OD_MACCWL_Q(acc, a, b) OD_MACCWL_Q_P(0, acc, a, b)
#define OD_MACCWL_Q_SAT(acc, a, b) OD_MACCWL_Q_SAT_P(0, acc, a, b)
#define OD_MACCWH_Q(acc, a, b) OD_MACCWH_Q_P(0, acc, a, b)
#define OD_MACCWH_Q_SAT(acc, a, b) OD_MACCWH_Q_SAT_P(0, acc, a, b)
#define OD_DOT4_BUU(acc, a, b) OD_DOT4_BUU_P(0, acc, a, b)
#define OD_DOT4_BUU_SAT(acc, a, b) OD_DOT4_BUU_SAT_P(0, acc, a, b)
#define OD_DOT2_HBL(acc, a, b) OD_DOT2_HBL_P(0, acc, a, b)
#define OD_DOT2_HBL_SAT(acc, a, b) OD_DOT2_HBL_SAT_P(0, acc, a, b)
#define OD_DOT2_HBH(acc, a, b) OD_DOT2_HBH_P(0, acc, a, b)
#define OD_DOT2_HBH_SAT(acc, a, b) OD_DOT2_HBH_SAT_P(0, acc, a, b)
#define OD_SADA_BU(acc, a, b) OD_SADA_BU_P(0, acc, a, b)
#define OD_SADA_BU_SAT(acc, a, b) OD_SADA_BU_SAT_P(0, acc, a, b)
#define OD_MACWW_Q(acc, a, b) OD_MACWW_Q_P(0, acc, a, b)
#define OD_MACWW_Q_SAT(acc, a, b) OD_MACWW_Q_SAT_P(0, acc, a, b)
#define OD_MSUWW_Q(acc, a, b) OD_MSUWW_Q_P(0, acc, a, b)
#define OD_MSUWW_Q_SAT(acc, a, b) OD_MSUWW_Q_SAT_P(0, acc, a, b)
#define OD_MULWW_Q(acc, a, b) OD_MULWW_Q_P(0, acc, a, b)
#define OD_MULWW_Q_SAT(acc, a, b) OD_MULWW_Q_SAT_P(0, acc, a, b)
#define OD_ACC_RND(acc, shift, rnd) OD_ACC_RND_P(0, acc, shift, rnd)
#define OD_ACC_EXT_P(src, shift, rnd, sat) OD_ACC_EXT_P_P(0, 0, src, shift, rnd, sat)
#define OD_MULHR_WQ(a, b) OD_MULHR_WQ_P(0, 0, a, b)
#define OD_MULHRC_WQ(a, b) OD_MULHRC_WQ_P(0, 0, a, b)

/* ------------------------------------------------------------------------------------------
 * custom-1: packed SIMD and saturating ALU (GPR results)
 * ------------------------------------------------------------------------------------------ */
#define OD_ADD_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 0, p, old, a, b)
#define OD_SUB_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 1, p, old, a, b)
#define OD_ADDS_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 2, p, old, a, b)
#define OD_SUBS_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 3, p, old, a, b)
#define OD_ABS_H_P(p, old, a) OD__RRI(OD_OPC_SIMD, 0, 4, p, old, a, 0)
#define OD_MIN_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 5, p, old, a, b)
#define OD_MAX_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 6, p, old, a, b)
#define OD_PACK_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 0, 7, p, old, a, b)
#define OD_ADD_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 0, p, old, a, b)
#define OD_SUB_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 1, p, old, a, b)
#define OD_ADDS_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 2, p, old, a, b)
#define OD_SUBS_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 3, p, old, a, b)
#define OD_ABS_B_P(p, old, a) OD__RRI(OD_OPC_SIMD, 1, 4, p, old, a, 0)
#define OD_MIN_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 5, p, old, a, b)
#define OD_MAX_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 6, p, old, a, b)
/* SEL.B: byte i of a where the lane-mask flag f(4 + i) is set, else of b */
#define OD_SEL_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 1, 7, p, old, a, b)
/* lane shifts by a register (rs2[3:0] for halves, rs2[2:0] for bytes) */
#define OD_SLL_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 2, 0, p, old, a, b)
#define OD_SRL_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 2, 1, p, old, a, b)
#define OD_SRA_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 2, 2, p, old, a, b)
#define OD_SLLS_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 2, 3, p, old, a, b)
#define OD_SLL_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 3, 0, p, old, a, b)
#define OD_SRL_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 3, 1, p, old, a, b)
#define OD_SRA_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 3, 2, p, old, a, b)
#define OD_SLLS_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 3, 3, p, old, a, b)
/* lane shifts by an immediate (0..15 for halves, 0..7 for bytes) */
#define OD_SLLI_H_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 2, 4, p, old, a, (imm) & 15)
#define OD_SRLI_H_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 2, 5, p, old, a, (imm) & 15)
#define OD_SRAI_H_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 2, 6, p, old, a, (imm) & 15)
#define OD_SLLSI_H_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 2, 7, p, old, a, (imm) & 15)
#define OD_SLLI_B_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 3, 4, p, old, a, (imm) & 7)
#define OD_SRLI_B_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 3, 5, p, old, a, (imm) & 7)
#define OD_SRAI_B_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 3, 6, p, old, a, (imm) & 7)
#define OD_SLLSI_B_P(p, old, a, imm) OD__RRI(OD_OPC_SIMD, 3, 7, p, old, a, (imm) & 7)
/* 32-bit saturating operations */
#define OD_ADDS_W_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 4, 0, p, old, a, b)
#define OD_SUBS_W_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 4, 1, p, old, a, b)
#define OD_ABSS_W_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 2, p, old, a, 0)
#define OD_SLLS_W_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 4, 3, p, old, a, b)
/* clip and rounding shifts by an immediate n (0..31) */
#define OD_CLIP_W_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 0, p, old, a, n)
#define OD_CLIPU_W_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 1, p, old, a, n)
#define OD_SRAR_W_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 2, p, old, a, n)
#define OD_SRARC_W_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 3, p, old, a, n)
/* leading sign bits, widening, narrowing (funct3 100 sub 4..7, 101 sub 4..7) */
#define OD_CLS_W_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 4, p, old, a, 0)
#define OD_CLS_H_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 4, p, old, a, 1)
#define OD_UNPK_BL_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 5, p, old, a, 0)
#define OD_UNPK_BH_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 5, p, old, a, 1)
#define OD_UNPKU_BL_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 5, p, old, a, 2)
#define OD_UNPKU_BH_P(p, old, a) OD__RRI(OD_OPC_SIMD, 4, 5, p, old, a, 3)
#define OD_NARS_WH_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 4, 6, p, old, a, b)
#define OD_NARSU_WH_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 4, 7, p, old, a, b)
#define OD_SRARI_H_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 4, p, old, a, (n) & 15)
#define OD_SRARCI_H_P(p, old, a, n) OD__RRI(OD_OPC_SIMD, 5, 5, p, old, a, (n) & 15)
#define OD_NARS_HB_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 5, 6, p, old, a, b)
#define OD_NARSU_HB_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 5, 7, p, old, a, b)
/* halfword exchange, halving, absolute difference (funct3 110) */
#define OD_ASX_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 0, p, old, a, b)
#define OD_SAX_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 1, p, old, a, b)
#define OD_ASXS_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 2, p, old, a, b)
#define OD_SAXS_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 3, p, old, a, b)
#define OD_HADD_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 4, p, old, a, b)
#define OD_HSUB_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 5, p, old, a, b)
#define OD_ABSD_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 6, 6, p, old, a, b)
/* unsigned bytes and packs (funct3 111) */
#define OD_ADDUS_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 0, p, old, a, b)
#define OD_SUBUS_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 1, p, old, a, b)
#define OD_MINU_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 2, p, old, a, b)
#define OD_MAXU_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 3, p, old, a, b)
#define OD_ABSDU_B_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 4, p, old, a, b)
#define OD_PACKHH_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 5, p, old, a, b)
#define OD_PACKHL_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 6, p, old, a, b)
#define OD_PACKLH_H_P(p, old, a, b) OD__RRR(OD_OPC_SIMD, 7, 7, p, old, a, b)

#define OD_ADD_H(a, b) OD_ADD_H_P(0, 0, a, b)
#define OD_SUB_H(a, b) OD_SUB_H_P(0, 0, a, b)
#define OD_ADDS_H(a, b) OD_ADDS_H_P(0, 0, a, b)
#define OD_SUBS_H(a, b) OD_SUBS_H_P(0, 0, a, b)
#define OD_ABS_H(a) OD_ABS_H_P(0, 0, a)
#define OD_MIN_H(a, b) OD_MIN_H_P(0, 0, a, b)
#define OD_MAX_H(a, b) OD_MAX_H_P(0, 0, a, b)
#define OD_PACK_H(a, b) OD_PACK_H_P(0, 0, a, b)
#define OD_ADD_B(a, b) OD_ADD_B_P(0, 0, a, b)
#define OD_SUB_B(a, b) OD_SUB_B_P(0, 0, a, b)
#define OD_ADDS_B(a, b) OD_ADDS_B_P(0, 0, a, b)
#define OD_SUBS_B(a, b) OD_SUBS_B_P(0, 0, a, b)
#define OD_ABS_B(a) OD_ABS_B_P(0, 0, a)
#define OD_MIN_B(a, b) OD_MIN_B_P(0, 0, a, b)
#define OD_MAX_B(a, b) OD_MAX_B_P(0, 0, a, b)
#define OD_SEL_B(a, b) OD_SEL_B_P(0, 0, a, b)
#define OD_SLL_H(a, b) OD_SLL_H_P(0, 0, a, b)
#define OD_SRL_H(a, b) OD_SRL_H_P(0, 0, a, b)
#define OD_SRA_H(a, b) OD_SRA_H_P(0, 0, a, b)
#define OD_SLLS_H(a, b) OD_SLLS_H_P(0, 0, a, b)
#define OD_SLL_B(a, b) OD_SLL_B_P(0, 0, a, b)
#define OD_SRL_B(a, b) OD_SRL_B_P(0, 0, a, b)
#define OD_SRA_B(a, b) OD_SRA_B_P(0, 0, a, b)
#define OD_SLLS_B(a, b) OD_SLLS_B_P(0, 0, a, b)
#define OD_SLLI_H(a, imm) OD_SLLI_H_P(0, 0, a, imm)
#define OD_SRLI_H(a, imm) OD_SRLI_H_P(0, 0, a, imm)
#define OD_SRAI_H(a, imm) OD_SRAI_H_P(0, 0, a, imm)
#define OD_SLLSI_H(a, imm) OD_SLLSI_H_P(0, 0, a, imm)
#define OD_SLLI_B(a, imm) OD_SLLI_B_P(0, 0, a, imm)
#define OD_SRLI_B(a, imm) OD_SRLI_B_P(0, 0, a, imm)
#define OD_SRAI_B(a, imm) OD_SRAI_B_P(0, 0, a, imm)
#define OD_SLLSI_B(a, imm) OD_SLLSI_B_P(0, 0, a, imm)
#define OD_ADDS_W(a, b) OD_ADDS_W_P(0, 0, a, b)
#define OD_SUBS_W(a, b) OD_SUBS_W_P(0, 0, a, b)
#define OD_ABSS_W(a) OD_ABSS_W_P(0, 0, a)
#define OD_SLLS_W(a, b) OD_SLLS_W_P(0, 0, a, b)
#define OD_CLIP_W(a, n) OD_CLIP_W_P(0, 0, a, n)
#define OD_CLIPU_W(a, n) OD_CLIPU_W_P(0, 0, a, n)
#define OD_SRAR_W(a, n) OD_SRAR_W_P(0, 0, a, n)
#define OD_SRARC_W(a, n) OD_SRARC_W_P(0, 0, a, n)
#define OD_CLS_W(a) OD_CLS_W_P(0, 0, a)
#define OD_CLS_H(a) OD_CLS_H_P(0, 0, a)
#define OD_UNPK_BL(a) OD_UNPK_BL_P(0, 0, a)
#define OD_UNPK_BH(a) OD_UNPK_BH_P(0, 0, a)
#define OD_UNPKU_BL(a) OD_UNPKU_BL_P(0, 0, a)
#define OD_UNPKU_BH(a) OD_UNPKU_BH_P(0, 0, a)
#define OD_NARS_WH(a, b) OD_NARS_WH_P(0, 0, a, b)
#define OD_NARSU_WH(a, b) OD_NARSU_WH_P(0, 0, a, b)
#define OD_NARS_HB(a, b) OD_NARS_HB_P(0, 0, a, b)
#define OD_NARSU_HB(a, b) OD_NARSU_HB_P(0, 0, a, b)
#define OD_ASX_H(a, b) OD_ASX_H_P(0, 0, a, b)
#define OD_SAX_H(a, b) OD_SAX_H_P(0, 0, a, b)
#define OD_ASXS_H(a, b) OD_ASXS_H_P(0, 0, a, b)
#define OD_SAXS_H(a, b) OD_SAXS_H_P(0, 0, a, b)
#define OD_HADD_H(a, b) OD_HADD_H_P(0, 0, a, b)
#define OD_HSUB_H(a, b) OD_HSUB_H_P(0, 0, a, b)
#define OD_ABSD_H(a, b) OD_ABSD_H_P(0, 0, a, b)
#define OD_ADDUS_B(a, b) OD_ADDUS_B_P(0, 0, a, b)
#define OD_SUBUS_B(a, b) OD_SUBUS_B_P(0, 0, a, b)
#define OD_MINU_B(a, b) OD_MINU_B_P(0, 0, a, b)
#define OD_MAXU_B(a, b) OD_MAXU_B_P(0, 0, a, b)
#define OD_ABSDU_B(a, b) OD_ABSDU_B_P(0, 0, a, b)
#define OD_PACKHH_H(a, b) OD_PACKHH_H_P(0, 0, a, b)
#define OD_PACKHL_H(a, b) OD_PACKHL_H_P(0, 0, a, b)
#define OD_PACKLH_H(a, b) OD_PACKLH_H_P(0, 0, a, b)
#define OD_SRARI_H(a, n) OD_SRARI_H_P(0, 0, a, n)
#define OD_SRARCI_H(a, n) OD_SRARCI_H_P(0, 0, a, n)

/* ------------------------------------------------------------------------------------------
 * custom-2: branch file (fd, fa, fb = static flags f0..f7, literals 0..7)
 * ------------------------------------------------------------------------------------------ */
#define OD_CMP_EQ_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 0, p, fd, a, b)
#define OD_CMP_NE_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 1, p, fd, a, b)
#define OD_CMP_LT_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 2, p, fd, a, b)
#define OD_CMP_GE_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 3, p, fd, a, b)
#define OD_CMP_LTU_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 4, p, fd, a, b)
#define OD_CMP_GEU_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 5, p, fd, a, b)
#define OD_CMP_TST_P(p, fd, a, b) OD__NRR(OD_OPC_FLAG, 0, 6, p, fd, a, b)
/* immediate compares: imm5 sign-extended (TST: zero-extended) */
#define OD_CMPI_EQ_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 0, p, fd, a, imm)
#define OD_CMPI_NE_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 1, p, fd, a, imm)
#define OD_CMPI_LT_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 2, p, fd, a, imm)
#define OD_CMPI_GE_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 3, p, fd, a, imm)
#define OD_CMPI_LTU_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 4, p, fd, a, imm)
#define OD_CMPI_GEU_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 5, p, fd, a, imm)
#define OD_CMPI_TST_P(p, fd, a, imm) OD__NRI(OD_OPC_FLAG, 1, 6, p, fd, a, imm)
#define OD_FAND_P(p, fd, fa, fb) OD__NNN(OD_OPC_FLAG, 2, 0, p, fd, fa, fb)
#define OD_FOR_P(p, fd, fa, fb) OD__NNN(OD_OPC_FLAG, 2, 1, p, fd, fa, fb)
#define OD_FXOR_P(p, fd, fa, fb) OD__NNN(OD_OPC_FLAG, 2, 2, p, fd, fa, fb)
#define OD_FNOT_P(p, fd, fa) OD__NNN(OD_OPC_FLAG, 2, 3, p, fd, fa, 0)
#define OD_FSET_P(p, fd) OD__NNN(OD_OPC_FLAG, 2, 4, p, fd, 0, 0)
#define OD_FCLR_P(p, fd) OD__NNN(OD_OPC_FLAG, 2, 5, p, fd, 0, 0)
/* FGET: fd = Z, N or V of the register holding v (its latest write), or of accumulator acc */
#define OD_FGET_Z_P(p, fd, v) OD__NR0(OD_OPC_FLAG, 3, 0, p, fd, v)
#define OD_FGET_N_P(p, fd, v) OD__NR0(OD_OPC_FLAG, 3, 1, p, fd, v)
#define OD_FGET_V_P(p, fd, v) OD__NR0(OD_OPC_FLAG, 3, 2, p, fd, v)
#define OD_FGET_ZA_P(p, fd, acc) OD__NNN(OD_OPC_FLAG, 3, 3, p, fd, acc, 0)
#define OD_FGET_NA_P(p, fd, acc) OD__NNN(OD_OPC_FLAG, 3, 4, p, fd, acc, 0)
#define OD_FGET_VA_P(p, fd, acc) OD__NNN(OD_OPC_FLAG, 3, 5, p, fd, acc, 0)
/* lane compares into the lane mask f4..f7 (byte lane i in f(4 + i); a halfword lane in both
 * of its byte flags): EQ, NE, LT, GE, LTU, GEU, TST */
#define OD__CMPL(f3, cond, p, a, b) OD__NRR(OD_OPC_FLAG, f3, cond, p, 4, a, b)
#define OD_CMPL_EQ_B_P(p, a, b) OD__CMPL(4, 0, p, a, b)
#define OD_CMPL_NE_B_P(p, a, b) OD__CMPL(4, 1, p, a, b)
#define OD_CMPL_LT_B_P(p, a, b) OD__CMPL(4, 2, p, a, b)
#define OD_CMPL_GE_B_P(p, a, b) OD__CMPL(4, 3, p, a, b)
#define OD_CMPL_LTU_B_P(p, a, b) OD__CMPL(4, 4, p, a, b)
#define OD_CMPL_GEU_B_P(p, a, b) OD__CMPL(4, 5, p, a, b)
#define OD_CMPL_TST_B_P(p, a, b) OD__CMPL(4, 6, p, a, b)
#define OD_CMPL_EQ_H_P(p, a, b) OD__CMPL(5, 0, p, a, b)
#define OD_CMPL_NE_H_P(p, a, b) OD__CMPL(5, 1, p, a, b)
#define OD_CMPL_LT_H_P(p, a, b) OD__CMPL(5, 2, p, a, b)
#define OD_CMPL_GE_H_P(p, a, b) OD__CMPL(5, 3, p, a, b)
#define OD_CMPL_LTU_H_P(p, a, b) OD__CMPL(5, 4, p, a, b)
#define OD_CMPL_GEU_H_P(p, a, b) OD__CMPL(5, 5, p, a, b)
#define OD_CMPL_TST_H_P(p, a, b) OD__CMPL(5, 6, p, a, b)

#define OD_CMP_EQ(fd, a, b) OD_CMP_EQ_P(0, fd, a, b)
#define OD_CMP_NE(fd, a, b) OD_CMP_NE_P(0, fd, a, b)
#define OD_CMP_LT(fd, a, b) OD_CMP_LT_P(0, fd, a, b)
#define OD_CMP_GE(fd, a, b) OD_CMP_GE_P(0, fd, a, b)
#define OD_CMP_LTU(fd, a, b) OD_CMP_LTU_P(0, fd, a, b)
#define OD_CMP_GEU(fd, a, b) OD_CMP_GEU_P(0, fd, a, b)
#define OD_CMP_TST(fd, a, b) OD_CMP_TST_P(0, fd, a, b)
#define OD_CMPI_EQ(fd, a, imm) OD_CMPI_EQ_P(0, fd, a, imm)
#define OD_CMPI_NE(fd, a, imm) OD_CMPI_NE_P(0, fd, a, imm)
#define OD_CMPI_LT(fd, a, imm) OD_CMPI_LT_P(0, fd, a, imm)
#define OD_CMPI_GE(fd, a, imm) OD_CMPI_GE_P(0, fd, a, imm)
#define OD_CMPI_LTU(fd, a, imm) OD_CMPI_LTU_P(0, fd, a, imm)
#define OD_CMPI_GEU(fd, a, imm) OD_CMPI_GEU_P(0, fd, a, imm)
#define OD_CMPI_TST(fd, a, imm) OD_CMPI_TST_P(0, fd, a, imm)
#define OD_FAND(fd, fa, fb) OD_FAND_P(0, fd, fa, fb)
#define OD_FOR(fd, fa, fb) OD_FOR_P(0, fd, fa, fb)
#define OD_FXOR(fd, fa, fb) OD_FXOR_P(0, fd, fa, fb)
#define OD_FNOT(fd, fa) OD_FNOT_P(0, fd, fa)
#define OD_FSET(fd) OD_FSET_P(0, fd)
#define OD_FCLR(fd) OD_FCLR_P(0, fd)
#define OD_FGET_Z(fd, v) OD_FGET_Z_P(0, fd, v)
#define OD_FGET_N(fd, v) OD_FGET_N_P(0, fd, v)
#define OD_FGET_V(fd, v) OD_FGET_V_P(0, fd, v)
#define OD_FGET_ZA(fd, acc) OD_FGET_ZA_P(0, fd, acc)
#define OD_FGET_NA(fd, acc) OD_FGET_NA_P(0, fd, acc)
#define OD_FGET_VA(fd, acc) OD_FGET_VA_P(0, fd, acc)
#define OD_CMPL_EQ_B(a, b) OD_CMPL_EQ_B_P(0, a, b)
#define OD_CMPL_NE_B(a, b) OD_CMPL_NE_B_P(0, a, b)
#define OD_CMPL_LT_B(a, b) OD_CMPL_LT_B_P(0, a, b)
#define OD_CMPL_GE_B(a, b) OD_CMPL_GE_B_P(0, a, b)
#define OD_CMPL_LTU_B(a, b) OD_CMPL_LTU_B_P(0, a, b)
#define OD_CMPL_GEU_B(a, b) OD_CMPL_GEU_B_P(0, a, b)
#define OD_CMPL_TST_B(a, b) OD_CMPL_TST_B_P(0, a, b)
#define OD_CMPL_EQ_H(a, b) OD_CMPL_EQ_H_P(0, a, b)
#define OD_CMPL_NE_H(a, b) OD_CMPL_NE_H_P(0, a, b)
#define OD_CMPL_LT_H(a, b) OD_CMPL_LT_H_P(0, a, b)
#define OD_CMPL_GE_H(a, b) OD_CMPL_GE_H_P(0, a, b)
#define OD_CMPL_LTU_H(a, b) OD_CMPL_LTU_H_P(0, a, b)
#define OD_CMPL_GEU_H(a, b) OD_CMPL_GEU_H_P(0, a, b)
#define OD_CMPL_TST_H(a, b) OD_CMPL_TST_H_P(0, a, b)

/* ------------------------------------------------------------------------------------------
 * custom-3: address generation (ptr = p0..p7, a literal 0..7), hardware loops, loop buffer
 * ------------------------------------------------------------------------------------------ */
/* pointer loads: [p], [p] then p += m, p += m then [p], [p + idx] */
#define OD_PLW_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 0, 0, p, old, ptr, 0)
#define OD_PLW_POST_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 0, 1, p, old, ptr, 0)
#define OD_PLW_PRE_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 0, 2, p, old, ptr, 0)
#define OD_PLW_IDX_P(p, old, ptr, idx) OD__RNR(OD_OPC_AGU, 0, 3, p, old, ptr, idx)
#define OD_PLH_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 1, 0, p, old, ptr, 0)
#define OD_PLH_POST_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 1, 1, p, old, ptr, 0)
#define OD_PLH_PRE_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 1, 2, p, old, ptr, 0)
#define OD_PLH_IDX_P(p, old, ptr, idx) OD__RNR(OD_OPC_AGU, 1, 3, p, old, ptr, idx)
/* pointer stores: value from a GPR (rs2), pointer in the rd field */
#define OD__PST(f3, sub, p, ptr, v)                                              \
  __asm__ volatile(".insn r %1, %2, %3, " OD_XREG(ptr) ", x0, %0"               \
                   :                                                             \
                   : "r"((uint32_t)(v)), "i"(OD_OPC_AGU), "i"(f3), "i"(OD_F7(p, sub)) \
                   : "memory")
#define OD_PSW_P(p, ptr, v) OD__PST(2, 0, p, ptr, v)
#define OD_PSW_POST_P(p, ptr, v) OD__PST(2, 1, p, ptr, v)
#define OD_PSW_PRE_P(p, ptr, v) OD__PST(2, 2, p, ptr, v)
#define OD_PSH_P(p, ptr, v) OD__PST(3, 0, p, ptr, v)
#define OD_PSH_POST_P(p, ptr, v) OD__PST(3, 1, p, ptr, v)
#define OD_PSH_PRE_P(p, ptr, v) OD__PST(3, 2, p, ptr, v)
/* dual X/Y load: xd = [p(xp)], yd = [p(4 + yp)], xp and yp literals 0..3; post_x and
 * post_y (0/1) select the post-modify of each pointer. xd and yd are lvalues. */
#define OD__XY_CODE(xp, yp) OD_XREG(OD__XY_##xp##_##yp)
#define OD__XY_0_0 0
#define OD__XY_1_0 1
#define OD__XY_2_0 2
#define OD__XY_3_0 3
#define OD__XY_0_1 4
#define OD__XY_1_1 5
#define OD__XY_2_1 6
#define OD__XY_3_1 7
#define OD__XY_0_2 8
#define OD__XY_1_2 9
#define OD__XY_2_2 10
#define OD__XY_3_2 11
#define OD__XY_0_3 12
#define OD__XY_1_3 13
#define OD__XY_2_3 14
#define OD__XY_3_3 15
#define OD_PLXY_P(p, xd, yd, xp, yp, post_x, post_y)                                  \
  __asm__ volatile(".insn r %2, %3, %4, %0, " OD__XY_CODE(xp, yp) ", %1"              \
                   : "+r"(xd), "+r"(yd)                                               \
                   : "i"(OD_OPC_AGU), "i"(4),                                         \
                     "i"(OD_F7(p, ((post_x) & 1) | (((post_y) & 1) << 1)))            \
                   : "memory")
/* pointer set-up: p, m, b, l and mode of pointer ptr from a GPR; PGET reads p, PGET_F the
 * field OD_PF_P, OD_PF_M, OD_PF_B, OD_PF_L or OD_PF_MODE (a decimal literal 0..4) */
#define OD_PSET_P(p, ptr, v) OD__NRR(OD_OPC_AGU, 5, 0, p, ptr, v, 0)
#define OD_MSET_P(p, ptr, v) OD__NRR(OD_OPC_AGU, 5, 1, p, ptr, v, 0)
#define OD_BSET_P(p, ptr, v) OD__NRR(OD_OPC_AGU, 5, 2, p, ptr, v, 0)
#define OD_LSET_P(p, ptr, v) OD__NRR(OD_OPC_AGU, 5, 3, p, ptr, v, 0)
#define OD_PMODE_P(p, ptr, v) OD__NRR(OD_OPC_AGU, 5, 4, p, ptr, v, 0)
#define OD_PGET_P(p, old, ptr) OD__RNR(OD_OPC_AGU, 5, 5, p, old, ptr, 0)
#define OD_PGET_F_P(p, old, ptr, field) OD__RNN(OD_OPC_AGU, 5, 5, p, old, ptr, field)
/* LP.SETUP: loop idx (0 inner, 1 outer) runs count times over the body from the next
 * instruction to the instruction at pc + 2 * n (n a constant 2..255, in halfwords) */
#define OD_LP_SETUP_P(p, idx, count, n)                                          \
  __asm__ volatile(".insn i %1, 6, " OD_XREG(idx) ", %0, %2"                    \
                   :                                                             \
                   : "r"((uint32_t)(count)), "i"(OD_OPC_AGU),                    \
                     "i"(((((((p) & 15) << 8) | ((n) & 255)) ^ 0x800) - 0x800))  \
                   : "memory")
/* loop-buffer lock-on-fill on; lock-on-fill off and every line unlocked */
#define OD_LB_LOCK_P(p) OD__NNN(OD_OPC_AGU, 7, 0, p, 0, 0, 0)
#define OD_LB_UNLOCK_P(p) OD__NNN(OD_OPC_AGU, 7, 1, p, 0, 0, 0)

#define OD_PLW(ptr) OD_PLW_P(0, 0, ptr)
#define OD_PLW_POST(ptr) OD_PLW_POST_P(0, 0, ptr)
#define OD_PLW_PRE(ptr) OD_PLW_PRE_P(0, 0, ptr)
#define OD_PLW_IDX(ptr, idx) OD_PLW_IDX_P(0, 0, ptr, idx)
#define OD_PLH(ptr) OD_PLH_P(0, 0, ptr)
#define OD_PLH_POST(ptr) OD_PLH_POST_P(0, 0, ptr)
#define OD_PLH_PRE(ptr) OD_PLH_PRE_P(0, 0, ptr)
#define OD_PLH_IDX(ptr, idx) OD_PLH_IDX_P(0, 0, ptr, idx)
#define OD_PSW(ptr, v) OD_PSW_P(0, ptr, v)
#define OD_PSW_POST(ptr, v) OD_PSW_POST_P(0, ptr, v)
#define OD_PSW_PRE(ptr, v) OD_PSW_PRE_P(0, ptr, v)
#define OD_PSH(ptr, v) OD_PSH_P(0, ptr, v)
#define OD_PSH_POST(ptr, v) OD_PSH_POST_P(0, ptr, v)
#define OD_PSH_PRE(ptr, v) OD_PSH_PRE_P(0, ptr, v)
#define OD_PLXY(xd, yd, xp, yp, post_x, post_y) OD_PLXY_P(0, xd, yd, xp, yp, post_x, post_y)
#define OD_PSET(ptr, v) OD_PSET_P(0, ptr, v)
#define OD_MSET(ptr, v) OD_MSET_P(0, ptr, v)
#define OD_BSET(ptr, v) OD_BSET_P(0, ptr, v)
#define OD_LSET(ptr, v) OD_LSET_P(0, ptr, v)
#define OD_PMODE(ptr, v) OD_PMODE_P(0, ptr, v)
#define OD_PGET(ptr) OD_PGET_P(0, 0, ptr)
#define OD_PGET_F(ptr, field) OD_PGET_F_P(0, 0, ptr, field)
#define OD_LP_SETUP(idx, count, n) OD_LP_SETUP_P(0, idx, count, n)
#define OD_LB_LOCK() OD_LB_LOCK_P(0)
#define OD_LB_UNLOCK() OD_LB_UNLOCK_P(0)

#endif /* __ASSEMBLER__ */

#endif /* OD_DSP_H */
