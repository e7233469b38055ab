/* Per-register dynamic flags of the branch file and the pointer fields read by PGET: every kind
 * of register write latches Z, N, V of its register (ALU, LUI, AUIPC, JAL link, load, MUL,
 * DIV, CSR read, FP result with an integer destination, PGET, both destinations of PLXY,
 * custom-1 and MAC-unit results), seen by a predicate on that register at distance 1 and 2
 * (forwarded from E2 and W) and by FGET; V only from saturating forms, cleared by any other
 * write; DSPXV and DSPSTAT.SV; x0's constant flags; the flag register x[rs1] of instructions
 * without a destination (PSET, LP.SETUP, PSW); a compare and FGET into a static flag; the
 * accumulator flags in DSPFLAGS; FGET and PGET reserved encodings; PGET of p, m, b, l and mode.
 * Expected values follow the specification's branch-file and custom-3 sections; the
 * scoreboard compares every instruction with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

  .section .data
  .balign 8
xbuf:
  .word 0x00000000, 0x80000001, 0x00000007, 0x00000000
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x00000000, 0xfffffff0, 0x00000000, 0x00000000

  .text
  .balign 4
od_skip_handler handler

/* ADD.H rd = a1 + a2 = 3 under predicate p on rd's own flags; fails with code unless rd ends
 * as expect (3 when the predicate holds, else the producer's value) */
.macro pred_rd rd, p, expect, code
  od_simd 0, 0, \rd, 11, 12, \p
  check x\rd, \expect, \code
.endm

/* f0 = flag kind (0 Z, 1 N, 2 V) of GPR r; fails with code unless it is val */
.macro fget_is kind, r, val, code
  fget \kind, 0, \r
  csrr t5, OD_CSR_DSPFLAGS
  andi t5, t5, 1
  check t5, \val, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  csrw OD_CSR_DSPSTAT, zero
  li a1, 1
  li a2, 2
  la s2, xbuf
  la s3, ybuf
  /* ---- base-ISA producers, predicate at distance 1 on the produced register (x10 = a0) */
  addi a0, zero, 0           /* Z */
  pred_rd 10, 9, 3, 1
  addi a0, zero, 5
  pred_rd 10, 9, 5, 2        /* Z clear: off */
  lui a0, 0x80000            /* N */
  pred_rd 10, 10, 3, 3
  lui a0, 0x7ffff            /* not N */
  pred_rd 10, 13, 3, 4
  auipc a0, 0                /* the pc: bit 31 set in the TCMs */
  pred_rd 10, 10, 3, 5
  jal a0, 1f                 /* link: the pc + 4, N */
1:
  pred_rd 10, 10, 3, 6
  /* ---- loads (one stall), MUL, DIV: the flags come with the value at W */
  lw a0, 0(s2)               /* 0: Z */
  pred_rd 10, 9, 3, 7
  lw a0, 4(s2)               /* 0x80000001: N */
  pred_rd 10, 10, 3, 8
  lh a0, 8(s2)               /* 7 */
  pred_rd 10, 9, 7, 9
  mul a0, a1, zero           /* 0: Z */
  pred_rd 10, 9, 3, 10
  li t0, -4
  mul a0, a1, t0             /* -4: N */
  pred_rd 10, 10, 3, 11
  divu a0, a1, zero          /* 0xffffffff: N */
  pred_rd 10, 10, 3, 12
  rem a0, a2, a2             /* 0: Z */
  pred_rd 10, 9, 3, 13
  csrw mscratch, zero
  csrr a0, mscratch          /* 0: Z */
  pred_rd 10, 9, 3, 14
  li t0, -1
  csrw mscratch, t0
  csrr a0, mscratch          /* N */
  pred_rd 10, 12, 3, 15
  fmv.w.x f1, zero
  feq.s a0, f1, f1           /* 1: not Z */
  pred_rd 10, 12, 3, 16
  fcvt.w.s a0, f1            /* 0: Z */
  pred_rd 10, 9, 3, 17
  /* ---- distance 2 (forwarded from W) and 3 (from the branch file) */
  li a0, 0
  addi a3, a3, 1
  pred_rd 10, 9, 3, 18
  li a0, 0
  addi a3, a3, 1
  addi a4, a4, 1
  pred_rd 10, 9, 3, 19
  /* the producer and its predicated consumer in one bundle never pair: same result */
  .balign 8
  li a0, 0
  od_simd 0, 0, 10, 11, 12, 9
  check a0, 3, 20
  /* a write of another register between producer and predicate changes nothing */
  li a0, 0
  li a3, 0x80000000
  od_simd 0, 1, 13, 13, 13   /* a3 = 0: Z(a3) */
  pred_rd 10, 9, 3, 21

  /* ---- V: saturating custom-1 forms set it, every other write clears it */
  li a3, 0x7fffffff
  od_simd 4, 0, 10, 13, 13   /* ADDS.W: 0x7fffffff, V */
  pred_rd 10, 11, 3, 22      /* under V: executes; ADD.H of 1 and 2 does not saturate */
  pred_rd 10, 11, 3, 23      /* V now clear: off (a0 stays 3) */
  od_simd 4, 0, 10, 13, 13
  fget_is 2, 10, 1, 24
  csrr t0, OD_CSR_DSPXV
  srli t0, t0, 10
  andi t0, t0, 1
  check t0, 1, 25            /* DSPXV bit 10 */
  csrr t0, OD_CSR_DSPSTAT
  andi t0, t0, 1
  check t0, 1, 26            /* SV from a GPR V */
  addi a0, a0, 0             /* a base write clears V(a0) */
  fget_is 2, 10, 0, 27
  csrr t0, OD_CSR_DSPXV
  srli t0, t0, 10
  andi t0, t0, 1
  check t0, 0, 28
  od_simd 4, 0, 10, 13, 13
  od_simd 0, 0, 10, 10, 12   /* a wrapping custom-1 form clears V */
  fget_is 2, 10, 0, 29
  /* DSPXV written: V of x11 set without changing its value, Z and N follow the value */
  li t0, 0xffffffff
  csrw OD_CSR_DSPXV, t0
  csrr t1, OD_CSR_DSPXV
  li t2, 0xfffffffe
  check_eq t1, t2, 30        /* bit 0 (x0) reads 0 */
  fget_is 2, 11, 1, 31
  fget_is 0, 11, 0, 32       /* a1 = 1: Z clear */
  fget_is 2, 0, 0, 33        /* x0: V = 0 */
  csrw OD_CSR_DSPXV, zero
  fget_is 2, 11, 0, 34
  csrw OD_CSR_DSPSTAT, zero

  /* ---- x0: Z = 1, N = 0, V = 0 whatever is written to it */
  addi zero, a1, 5
  fget_is 0, 0, 1, 35
  fget_is 1, 0, 0, 36
  /* ---- pointer loads: both destinations of PLXY, PGET */
  pset 0, 18
  pset 4, 19
  plxy 14, 15, 0, 0, 0       /* a4 = [xbuf] = 0: Z; a5 = [ybuf] = 0: Z */
  pred_rd 14, 9, 3, 37
  pred_rd 15, 9, 3, 38
  li t0, 4
  mset 0, 5
  mset 4, 5
  plxy 14, 15, 0, 0, 3       /* post-modify both: a4 = 0, a5 = 0 */
  plxy 14, 15, 0, 0, 3       /* a4 = 0x80000001: N; a5 = 0xfffffff0: N */
  fget_is 1, 14, 1, 39
  fget_is 1, 15, 1, 40
  fget_is 2, 15, 0, 41
  plw 16, 0, 0               /* a6 = [xbuf + 8] = 7 */
  pred_rd 16, 12, 3, 42
  pget 10, 1                 /* p1 = 0 after reset or earlier tests: Z */
  li t0, 0
  pset 1, 5
  pget 10, 1
  pred_rd 10, 9, 3, 43

  /* ---- instructions without a destination test x[rs1] */
  li t1, 0x100
  li t2, 0
  pset 2, 6, 9               /* PSET p2 = t1 under Z(t1): off */
  pset 2, 7, 9               /* PSET p2 = t2 under Z(t2): executes */
  pget 10, 2
  check a0, 0, 44
  pset 2, 6, 12              /* under !Z(t1): executes */
  pget 10, 2
  check a0, 0x100, 45
  li t0, 0
  li s11, 0
  lp_setup_n 0, 5, 8, 12     /* LP.SETUP with count 0 under !Z(count): off, no trap */
  nop
  nop
  nop
  check s11, 0, 46
  /* PSW: rs1-field 0, the flag register is x0: Z always set */
  li t0, 0x5a
  la s4, xbuf
  pset 3, 20
  psw 3, 5, 0, 9             /* under Z(x0): executes */
  lw t1, 0(s4)
  check t1, 0x5a, 47
  li t0, 0x77
  psw 3, 5, 0, 12            /* under !Z(x0): never */
  lw t1, 0(s4)
  check t1, 0x5a, 48
  sw zero, 0(s4)

  /* ---- compares and FGET into static flags predicate other registers */
  li a3, -3
  fget 1, 3, 13              /* f3 = N(a3) */
  li a0, 0
  od_simd 0, 0, 10, 11, 12, 4
  check a0, 3, 49
  cmpi 2, 3, 13, 0           /* f3 = a3 < 0 */
  li a0, 0
  od_simd 0, 0, 10, 11, 12, 4
  check a0, 3, 50

  /* ---- accumulator flags: their own row of DSPFLAGS, FGET, predicates on them */
  li t0, -1
  acc_wlo 2, 5               /* a2 = -1: N(a2) = DSPFLAGS bit 15 */
  csrr t1, OD_CSR_DSPFLAGS
  srli t1, t1, 14
  andi t1, t1, 7
  check t1, 2, 51
  acc_clr 3                  /* Z(a3) = DSPFLAGS bit 17 */
  csrr t1, OD_CSR_DSPFLAGS
  srli t1, t1, 17
  andi t1, t1, 7
  check t1, 1, 52
  acc_wlo 3, 11, 9           /* under Z(a3): a3 = 1 */
  acc_ext 10, 3, 0
  check a0, 1, 53
  fget 0, 0, 3, 1            /* f0 = Z(a3) = 0 */
  csrr t1, OD_CSR_DSPFLAGS
  andi t1, t1, 1
  check t1, 0, 54
  li t1, 0x000ff000          /* DSPFLAGS write: the accumulator flags of a1..a3 */
  csrw OD_CSR_DSPFLAGS, t1
  csrr t2, OD_CSR_DSPFLAGS
  check_eq t1, t2, 55
  fget 2, 1, 3, 1            /* f1 = V(a3) = DSPFLAGS bit 19 */
  csrr t2, OD_CSR_DSPFLAGS
  andi t2, t2, 2
  check t2, 2, 56
  csrw OD_CSR_DSPFLAGS, zero

  /* ---- PGET of every field */
  li t0, 0x80101004
  pset 6, 5
  li t0, -8
  mset 6, 5
  li t0, 0x80101000
  bset 6, 5
  li t0, 24
  lset 6, 5
  li t0, 1
  pmode 6, 5
  pgetf 10, 6, 0
  li t1, 0x80101004
  check_eq a0, t1, 60
  pgetf 10, 6, 1
  check a0, -8, 61
  pgetf 10, 6, 2
  li t1, 0x80101000
  check_eq a0, t1, 62
  pgetf 10, 6, 3
  check a0, 24, 63
  pgetf 10, 6, 4
  check a0, 1, 64
  li t0, 3
  pmode 6, 5                 /* 3 is stored as 0 */
  pgetf 10, 6, 4
  check a0, 0, 65
  li t0, 2
  pmode 6, 5
  pgetf 12, 6, 4, 0          /* visible to the next instruction */
  check a2, 2, 66
  pgetf 10, 6, 3, 1          /* under f0 (clear): off */
  check a0, 0, 67

  /* ---- reserved encodings */
  illegal_xr 0x5B, 3, 6, 0, 10, 0, 0, 70     /* FGET sub 6 */
  illegal_xr 0x5B, 3, 7, 0, 10, 0, 0, 71     /* FGET sub 7 */
  illegal_xr 0x5B, 3, 0, 0, 10, 1, 0, 72     /* FGET rs2-field != 0 */
  illegal_xr 0x5B, 3, 3, 0, 4, 0, 0, 73      /* FGET of an accumulator, rs1-field[4:2] != 0 */
  illegal_xr 0x5B, 3, 0, 8, 10, 0, 0, 74     /* FGET rd[4:3] != 0 */
  illegal_xr 0x7B, 5, 5, 10, 0, 5, 0, 75     /* PGET field 5 */
  illegal_xr 0x7B, 5, 5, 10, 0, 31, 1, 76    /* PGET field 31 under a false predicate */
  .option pop
  pass
