/* Register access through every DBG_ACMD space at the top level (debug-unit chapter,
 * DBG_ACMD and "Instruction injection"), with od_dbg_check_sequence (+dbg_check=regs). The
 * program loads its constants into the registers: x8..x31 from rg_gpr, f0..f31 from rg_fpr,
 * a0..a3 from rg_acc ([31:0] by ACC.WLO, then the guard bits [39:32] by ACC.WHI), every field
 * of p0..p7 from rg_ptr (p, m, b, l, mode), then DSPFLAGS and mscratch from rg_csr, and waits
 * at meeting point 1. The debugger reads every one of them and compares it with the
 * constants, runs program-buffer instructions with their own operands (a 32-bit and a 16-bit
 * load, FADD.S, a store), then writes x20, f7, f20 and every field of p3 with the values of
 * rg_new and reads each back; it writes and reads back a1, mscratch and DSPFLAGS, then restores
 * them. After the resume the program checks the written registers, the restored CSRs, the
 * FADD.S result in f5 and the word the program buffer stored. */
#include "dbg_check.h"
#include "od_dsp_asm.h"

  dbgc_go_word

  .section .data
  .balign 8
  .globl rg_gpr
rg_gpr:                       /* x8 .. x31; x9 holds the address of rg_fpr */
  .word 0x08A50008
  .word rg_fpr
  .set k, 10
  .rept 22
  .word 0x5100F000 + (k << 16) + k * 0x11
  .set k, k + 1
  .endr
  .globl rg_fpr
rg_fpr:                       /* f0 .. f31; f1 = 1.5, f2 = 2.25 */
  .word 0xBF000000
  .word 0x3FC00000
  .word 0x40100000
  .set k, 3
  .rept 29
  .word 0x42000000 + (k << 18) + k * 0x101
  .set k, k + 1
  .endr
  .globl rg_acc
rg_acc:                       /* a0 .. a3: [31:0], then [39:32] in the low byte */
  .word 0x87654321, 0x000000A5
  .word 0x00000001, 0x0000007F
  .word 0xFFFFFFFF, 0x00000080
  .word 0x12345678, 0x000000FF
  .globl rg_ptr
rg_ptr:                       /* p0 .. p7: p, m, b, l, mode */
  .set k, 0
  .rept 8
  .word 0x80100000 + k * 0x104, 0x00000004 + k * 8, 0x80100400 + k * 0x40
  .word 0x00000020 + k * 4, k % 3
  .set k, k + 1
  .endr
  .globl rg_csr
rg_csr:                       /* DSPFLAGS [19:0], mscratch */
  .word 0x000A5C3
  .word 0x13579BDF
  .globl rg_new
rg_new:                       /* x20, f7, f20, mscratch, DSPFLAGS, p3 p, m, b, l, mode */
  .word 0xC0FFEE20
  .word 0x40490FDB
  .word 0xC2F6E979
  .word 0x2468ACE0
  .word 0x0005A3C
  .word 0x80100800, 0xFFFFFFFC, 0x80100700, 0x00000100, 1
  .globl rg_store
rg_store:                     /* written by the program buffer's store */
  .word 0
  .word 0

TEST_BEGIN
  .option push
  .option norvc
  la t0, rg_fpr
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  flw f\r, (\r * 4)(t0)
  .endr
  la t0, rg_acc
  .irp a, 0,1,2,3
  lw t1, (\a * 8)(t0)
  acc_wlo \a, 6
  lw t1, (\a * 8 + 4)(t0)
  acc_whi \a, 6
  .endr
  la t0, rg_ptr
  .irp p, 0,1,2,3,4,5,6,7
  lw t1, (\p * 20)(t0)
  pset \p, 6
  lw t1, (\p * 20 + 4)(t0)
  mset \p, 6
  lw t1, (\p * 20 + 8)(t0)
  bset \p, 6
  lw t1, (\p * 20 + 12)(t0)
  lset \p, 6
  lw t1, (\p * 20 + 16)(t0)
  pmode \p, 6
  .endr
  la t0, rg_csr
  lw t1, 0(t0)
  csrw OD_CSR_DSPFLAGS, t1
  lw t1, 4(t0)
  csrw mscratch, t1
  la t0, rg_gpr
  .irp r, 8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  lw x\r, ((\r - 8) * 4)(t0)
  .endr
  dbgc_sync 1
  .option pop
  la s2, rg_new
  lw t0, 0(s2)
  check_eq x20, t0, 1
  fmv.x.w t1, f7
  lw t0, 4(s2)
  check_eq t1, t0, 2
  fmv.x.w t1, f20
  lw t0, 8(s2)
  check_eq t1, t0, 3
  la t2, rg_csr               /* restored by the debugger after its writes */
  csrr t1, mscratch
  lw t0, 4(t2)
  check_eq t1, t0, 4
  csrr t1, OD_CSR_DSPFLAGS
  lw t0, 0(t2)
  check_eq t1, t0, 5
  pgetf 6, 3, 0
  lw t0, 20(s2)
  check_eq t1, t0, 6
  pgetf 6, 3, 1
  lw t0, 24(s2)
  check_eq t1, t0, 7
  pgetf 6, 3, 2
  lw t0, 28(s2)
  check_eq t1, t0, 8
  pgetf 6, 3, 3
  lw t0, 32(s2)
  check_eq t1, t0, 9
  pgetf 6, 3, 4
  lw t0, 36(s2)
  check_eq t1, t0, 10
  fmv.x.w t1, f5
  li t0, 0x40700000           /* 1.5 + 2.25 = 3.75 */
  check_eq t1, t0, 11
  la t0, rg_store
  lw t1, 0(t0)
  la t0, rg_gpr
  lw t0, 8(t0)                /* x10's constant, stored by the program buffer */
  check_eq t1, t0, 12
  dbgc_sync 2
  pass
