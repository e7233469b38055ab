/* F extension CSRs: fflags accrues the flags of every FP instruction in program order until
 * software writes it; frm holds the dynamic rounding mode; fcsr is frm (bits 7:5) and fflags
 * (bits 4:0). A static rounding mode of 5 or 6, or the dynamic mode with a reserved frm
 * (5, 6, 7), makes a rounding FP instruction illegal (cause 2), with no write and no flag;
 * instructions that do not round (sign injection, min/max, compares, classify, moves, loads,
 * stores) ignore frm. The handler counts traps in s9, keeps mcause in s10 and returns past the
 * 32-bit trapping instruction. */
#include "od_fp_test.h"

  .option norvc

  .text
  .balign 4
handler:
  addi s9, s9, 1
  csrr s10, mcause
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li s9, 0
  li s10, 0
  fsflags zero
  fsrmi zero, 0
  fset f1, F_ONE
  fset f2, F_PZERO
  fset f3, 0x33800000   /* 2^-24 */
  fset f4, F_SNAN
  fset f5, F_MAX

  /* Accrual over several instructions, in order */
  fdiv.s f10, f1, f2        /* DZ */
  fadd.s f11, f1, f3        /* NX */
  frflags a1
  check a1, (FL_DZ | FL_NX), 1
  fmin.s f12, f4, f1        /* NV */
  fmul.s f13, f5, f5        /* OF NX */
  frflags a1
  check a1, (FL_NV | FL_DZ | FL_OF | FL_NX), 2
  fsflags a1, zero
  check a1, (FL_NV | FL_DZ | FL_OF | FL_NX), 3
  frflags a1
  check a1, 0, 4
  /* Instructions without exceptions leave fflags alone */
  fadd.s f14, f1, f1
  fsgnj.s f14, f1, f4
  feq.s a2, f1, f1
  fmv.x.w a2, f4
  fclass.s a2, f4
  frflags a1
  check a1, 0, 5
  /* Set and clear bits through csrrs/csrrc, then accrue on top */
  csrrsi a1, fflags, FL_UF
  check a1, 0, 6
  fadd.s f14, f1, f3
  csrrci a1, fflags, FL_UF
  check a1, (FL_UF | FL_NX), 7
  frflags a1
  check a1, FL_NX, 8
  fsflags zero

  /* fcsr is frm and fflags together; writes keep only the defined bits */
  fsrmi 2
  fdiv.s f10, f1, f2
  frcsr a1
  check a1, ((2 << 5) | FL_DZ), 10
  li a2, 0xffffffff
  fscsr a1, a2
  check a1, ((2 << 5) | FL_DZ), 11
  frcsr a1
  check a1, 0xff, 12
  frrm a1
  check a1, 7, 13
  frflags a1
  check a1, 0x1f, 14
  li a2, 0x2b
  fsrm a1, a2
  check a1, 7, 15
  frrm a1
  check a1, 3, 16
  frcsr a1
  check a1, ((3 << 5) | 0x1f), 17
  fscsr zero
  frcsr a1
  check a1, 0, 18
  check s9, 0, 19

  /* Reserved static rounding modes 5 and 6: illegal (OP-FP FADD.S with rm = 5, FMADD.S with
   * rm = 6, FCVT.S.W with rm = 5) */
  fset f20, 0x12345678
  .insn r 0x53, 5, 0x00, f20, f1, f1
  check s9, 1, 20
  check s10, 2, 21
  .insn r4 0x43, 6, 0, f20, f1, f1, f1
  check s9, 2, 22
  .insn r 0x53, 5, 0x68, f20, x0, f0
  check s9, 3, 23
  fcheck f20, 0x12345678, 24

  /* Dynamic mode with a reserved frm */
  fsrmi 5
  fadd.s f20, f1, f3, dyn
  check s9, 4, 30
  check s10, 2, 31
  fsrmi 6
  fcvt.w.s a3, f1, dyn
  check s9, 5, 32
  fsqrt.s f20, f1, dyn
  check s9, 6, 33
  fsrmi 7
  fmadd.s f20, f1, f1, f1, dyn
  check s9, 7, 34
  fdiv.s f20, f1, f3, dyn
  check s9, 8, 35
  fcheck f20, 0x12345678, 36
  frflags a1
  check a1, 0, 37
  /* The same instructions with a static mode are legal whatever frm holds */
  fadd.s f20, f1, f1, rne
  fcheck f20, F_TWO, 38
  /* Instructions that do not round ignore a reserved frm */
  fsgnjn.s f21, f1, f1
  fmin.s f21, f1, f21
  feq.s a3, f1, f1
  fclass.s a3, f1
  fmv.x.w a3, f1
  fmv.w.x f22, a3
  fsw f22, -16(sp)
  flw f23, -16(sp)
  check s9, 8, 39
  fcheck f23, F_ONE, 40
  /* A legal frm again: the dynamic mode works */
  fsrmi 3
  fadd.s f20, f1, f3, dyn
  fcheck f20, 0x3f800001, 41
  check s9, 8, 42
  fsrmi 0
  fsflags zero
  pass
