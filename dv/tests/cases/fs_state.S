/* mstatus.FS and SD (programmer's model, FP state; registers chapter, mstatus).
 * With FS = Off, written just before, every F instruction kind (FLW, FSW, arithmetic, fused
 * multiply-add, divide, moves, compare, classify, conversions, C.FLW, C.FSW, C.FLWSP,
 * C.FSWSP) and every CSR instruction on fflags, frm and fcsr, read or write, is an illegal
 * instruction with mtval = its bits (16-bit encodings zero-extended), and changes no register
 * or memory. Initial and Clean execute; FS stays as written for FMV.X.W, FSW, an FP compare,
 * FCLASS, an exact FCVT.W.S and a CSR read of fflags, and becomes Dirty (SD = 1) on an FP
 * register write (FLW, C.FLW, FMV.W.X, FADD.S, FCVT.S.W), a flag accrual without an FP
 * register write (FEQ.S on a signaling NaN, inexact FCVT.W.S) and a CSR write of fflags, frm
 * or fcsr. A trapping FLW (misaligned, running past the end of the X DTCM: cause 4, mtval its
 * address) changes nothing, neither FS nor its destination; an ECALL and its MRET leave FS; a
 * write of mstatus sets any of the four values. The instructions are written by their bits
 * (the mnemonic in the comment) so that the expected mtval is the instruction itself. */
#include "od_test.h"

#define FS_SHIFT 13
#define FS_MASK  0x6000

  .section .data
  .balign 4
rec:
  .word -1                  /* mcause of the last trap, -1 for none */
  .word 0                   /* mtval */
  .word 0                   /* mstatus seen by the handler */
fdata:
  .word 0x22222222
  .word 0x3fc00000          /* 1.5 */
  .word 0x7f800001          /* signaling NaN */
  .word 0x3f800000          /* 1.0 */
  .word 0x33333333          /* FSW target */

  .text
  .balign 4
/* Records mcause, mtval and mstatus and resumes s11 bytes after the trapping instruction.
 * Uses t3..t5 only; no FP instruction. */
handler:
  la t3, rec
  csrr t4, mcause
  sw t4, 0(t3)
  csrr t4, mtval
  sw t4, 4(t3)
  csrr t4, mstatus
  sw t4, 8(t3)
  csrr t4, mepc
  add t4, t4, s11
  csrw mepc, t4
  mret

/* The last instruction trapped with cause and mtval; clears the record. */
.macro expect_trap cause, tval, code
  lw t0, 0(s0)
  check t0, \cause, \code
  lw t0, 4(s0)
  li t1, \tval
  check_eq t0, t1, \code + 1
  li t0, -1
  sw t0, 0(s0)
.endm

.macro expect_no_trap code
  lw t0, 0(s0)
  check t0, -1, \code
.endm

/* mstatus.FS == fs and mstatus.SD == sd. */
.macro fs_is fs, sd, code
  csrr t0, mstatus
  srli t1, t0, FS_SHIFT
  andi t1, t1, 3
  check t1, \fs, \code
  srli t1, t0, 31
  check t1, \sd, \code + 1
.endm

.macro fs_set fs
  li t0, FS_MASK
  csrc mstatus, t0
  li t0, (\fs) << FS_SHIFT
  csrs mstatus, t0
.endm

/* A 32-bit instruction given by its bits that must be illegal. */
.macro ill32 w, code
  li s11, 4
  .word \w
  expect_trap 2, \w, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, rec
  la a0, fdata
  addi s1, a0, 16           /* FSW target, and sp of C.FLWSP / C.FSWSP */

  /* Initial: known FP register values for the no-change checks */
  fs_set 1
  fs_is 1, 0, 1
  li t0, 0x11111111
  fmv.w.x fa0, t0
  fmv.w.x fs0, t0
  fs_is 3, 1, 3

  /* Off: written by the instruction just before the first F instruction */
  li t0, FS_MASK
  csrc mstatus, t0
  ill32 0x00052507, 10      /* flw fa0, 0(a0) */
  fs_is 0, 0, 12
  ill32 0x00A52027, 16      /* fsw fa0, 0(a0) */
  ill32 0x00C5F553, 18      /* fadd.s fa0, fa1, fa2 */
  ill32 0x68C5F543, 20      /* fmadd.s fa0, fa1, fa2, fa3 */
  ill32 0x18C5F553, 22      /* fdiv.s fa0, fa1, fa2 */
  ill32 0xF0058553, 24      /* fmv.w.x fa0, a1 */
  li a0, 0x1234
  ill32 0xE0058553, 26      /* fmv.x.w a0, fa1 */
  ill32 0xA0C5A553, 28      /* feq.s a0, fa1, fa2 */
  ill32 0xC0059553, 30      /* fcvt.w.s a0, fa1, rtz */
  ill32 0xE0059553, 32      /* fclass.s a0, fa1 */
  ill32 0xD005F553, 34      /* fcvt.s.w fa0, a1 */
  ill32 0x00102573, 36      /* csrr a0, fflags */
  ill32 0x0020D073, 38      /* csrwi frm, 1 */
  ill32 0x00359073, 40      /* csrw fcsr, a1 */
  check a0, 0x1234, 42      /* no integer destination was written */
  la a0, fdata
  mv s3, s0
  mv s4, sp
  mv s0, a0                 /* x8 = fdata for the compressed forms */
  mv sp, s1
  li s11, 2
  .hword 0x6000             /* c.flw fs0, 0(s0) */
  .hword 0xE000             /* c.fsw fs0, 0(s0) */
  .hword 0x6402             /* c.flwsp fs0, 0(sp) */
  .hword 0xE022             /* c.fswsp fs0, 0(sp) */
  mv sp, s4
  mv s0, s3
  lw t0, 0(s0)
  check t0, 2, 44
  lw t0, 4(s0)
  check t0, 0xE022, 45      /* the last one; each traps or the FSW targets change */
  li t0, -1
  sw t0, 0(s0)
  la a0, fdata
  lw t0, 0(a0)
  check t0, 0x22222222, 46
  lw t0, 16(a0)
  check t0, 0x33333333, 47
  fs_is 0, 0, 48

  /* Initial: nothing above wrote FP state */
  fs_set 1
  fmv.x.w t0, fa0
  check t0, 0x11111111, 50
  fmv.x.w t0, fs0
  check t0, 0x11111111, 51
  expect_no_trap 52
  fs_is 1, 0, 53
  csrwi fflags, 0
  fs_is 3, 1, 55            /* a CSR write of fflags */

  /* Clean: instructions that write no FP state leave it */
  fs_set 2
  fs_is 2, 0, 60
  flw fa1, 4(a0)            /* 1.5: an FP register write */
  fs_is 3, 1, 62
  fs_set 2
  fmv.x.w t0, fa1
  fsw fa1, 16(a0)
  fclass.s t0, fa1
  flw fa2, 12(a0)           /* 1.0 */
  fs_set 2
  feq.s t0, fa1, fa2
  fcvt.w.s t0, fa2, rtz     /* exact */
  csrr t0, fflags
  csrr t0, fcsr
  fs_is 2, 0, 64
  csrr t0, fflags
  check t0, 0, 66
  expect_no_trap 67
  /* flag accruals with no FP register write */
  flw fa3, 8(a0)            /* signaling NaN */
  fs_set 2
  feq.s t0, fa3, fa2        /* invalid: NV */
  fs_is 3, 1, 68
  csrwi fflags, 0
  fs_set 2
  fcvt.w.s t0, fa1, rtz     /* 1.5: inexact */
  fs_is 3, 1, 70
  csrr t0, fflags
  check t0, 1, 72
  /* CSR writes of frm and fcsr */
  fs_set 2
  csrwi frm, 0
  fs_is 3, 1, 74
  fs_set 2
  csrw fcsr, zero
  fs_is 3, 1, 76
  /* FP register writes from integer values and arithmetic */
  fs_set 2
  li t0, 0x40000000
  fmv.w.x fa4, t0
  fs_is 3, 1, 78
  fs_set 2
  fcvt.s.w fa5, t0
  fs_is 3, 1, 80
  fs_set 2
  fadd.s fa5, fa2, fa2
  fs_is 3, 1, 82
  fs_set 2
  mv s3, s0
  mv s0, a0
  .option push
  .option rvc
  c.flw fs1, 12(s0)
  .option pop
  mv s0, s3
  fs_is 3, 1, 84
  fmv.x.w t0, fs1
  check t0, 0x3f800000, 86
  /* a trapping FLW changes nothing: misaligned in the last row of the X DTCM (it ends at the
   * stack top) and running past its end */
  li t0, 0x44444444
  fmv.w.x fa6, t0
  fs_set 2
  li s11, 4
  la a1, __stack_top
  flw fa6, -2(a1)           /* misaligned past the end of the X DTCM */
  lw t0, 0(s0)
  check t0, 4, 88
  lw t0, 4(s0)
  addi t1, a1, -2
  check_eq t0, t1, 89
  li t0, -1
  sw t0, 0(s0)
  fs_is 2, 0, 90
  fmv.x.w t0, fa6
  check t0, 0x44444444, 104
  fs_is 2, 0, 106
  /* an exception and its MRET leave FS; the handler sees the interrupted FS */
  li s11, 4
  ecall
  lw t0, 0(s0)
  check t0, 11, 92
  li t0, -1
  sw t0, 0(s0)
  lw t0, 8(s0)
  srli t0, t0, FS_SHIFT
  andi t0, t0, 3
  check t0, 2, 93
  fs_is 2, 0, 94
  /* a write of mstatus sets each value, SD follows FS = Dirty */
  fs_set 3
  fs_is 3, 1, 96
  fs_set 0
  fs_is 0, 0, 98
  ill32 0x00C5F553, 100     /* fadd.s fa0, fa1, fa2 */
  fs_set 1
  fs_is 1, 0, 102
  .option pop
  pass
