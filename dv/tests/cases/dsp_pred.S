/* Branch file and predication: compares (register and immediate, every condition) and flag
 * logic into the static flags, DSPFLAGS and DSPSTAT reads and writes, every predicate code
 * with a true and a false outcome, and a predicated-off instruction of every kind (MAC,
 * accumulator operation, ACC.EXT, SIMD, compare, flag operation, pointer load with
 * post-modify from a misaligned pointer, pointer store, dual X/Y load, pointer set-up, PGET):
 * it retires with no register, accumulator, flag, pointer or memory change and no trap.
 * A dynamic predicate tests the flags of the instruction's flag register (its destination):
 * flags written in E1 (compares, SIMD, base ALU) feed the next instruction's predicate;
 * flags of a MAC or a pointer load feed it one cycle later. Expected values follow the
 * specification's branch-file rules. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 8
xbuf:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888

/* pred_pair p, on, off: with DSPFLAGS = on the static predicate p is true, with off false */
.macro pred_pair p, on, off, code
  li t0, \on
  csrw OD_CSR_DSPFLAGS, t0
  li a0, 0
  od_simd 0, 0, 10, 11, 12, \p
  check a0, 3, \code
  li t0, \off
  csrw OD_CSR_DSPFLAGS, t0
  li a0, 7
  od_simd 0, 0, 10, 11, 12, \p
  check a0, 7, (\code + 100)
.endm

/* dyn_pair p, on, off: ADD.H a0 = a1 + a2 under the dynamic predicate p, which tests a0's own
 * flags: true after a0 = on (a base-ISA write), false after a0 = off */
.macro dyn_pair p, on, off, code
  li a0, \on
  od_simd 0, 0, 10, 11, 12, \p
  check a0, 3, \code
  li a0, \off
  od_simd 0, 0, 10, 11, 12, \p
  check a0, \off, (\code + 100)
.endm

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPFLAGS, zero
  csrw OD_CSR_DSPSTAT, zero
  /* compares: f0 = 3 == 3, f1 = 3 != 3, f2 = -1 < 1, f3 = -1 >= 1, f4 = -1 <u 1,
   * f5 = -1 >=u 1, f6 = 6 & 3 != 0, f7 = 4 & 3 != 0 */
  li a1, 3
  li a2, 3
  li a3, -1
  li a4, 1
  li a5, 6
  li a6, 4
  cmp 0, 0, 11, 12
  cmp 1, 1, 11, 12
  cmp 2, 2, 13, 14
  cmp 3, 3, 13, 14
  cmp 4, 4, 13, 14
  cmp 5, 5, 13, 14
  cmp 6, 6, 15, 11
  cmp 6, 7, 16, 11
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x65, 1
  /* immediate compares: sign-extended immediate, zero-extended for TST */
  cmpi 0, 0, 13, 31          /* -1 == -1 */
  cmpi 2, 1, 13, 0           /* -1 < 0 */
  cmpi 4, 2, 13, 0           /* -1 <u 0: no */
  cmpi 6, 3, 15, 16          /* 6 & 16 */
  cmpi 6, 4, 13, 16          /* -1 & 16 */
  cmpi 1, 5, 11, 3
  cmpi 3, 6, 11, 4
  cmpi 5, 7, 11, 2
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x93, 2
  /* flag logic */
  od_flop 0, 2, 0, 1         /* f2 = f0 & f1 = 1 */
  od_flop 1, 3, 2, 5         /* f3 = f2 | f5 = 1 */
  od_flop 2, 5, 0, 1         /* f5 = f0 ^ f1 = 0 */
  od_flop 3, 6, 5, 0         /* f6 = !f5 = 1 */
  od_flop 4, 0, 0, 0         /* f0 = 1 */
  od_flop 5, 7, 0, 0         /* f7 = 0 */
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x5f, 3
  /* DSPFLAGS: static flags and Z, N, V of the accumulators written and read back */
  li t0, 0x7ff
  csrw OD_CSR_DSPFLAGS, t0
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x7ff, 4
  li t0, 0xfffff8a5
  csrw OD_CSR_DSPFLAGS, t0
  csrr a0, OD_CSR_DSPFLAGS
  li t0, 0xff8a5
  check_eq a0, t0, 5
  /* every predicate code: SIMD ADD.H a0 = 1 + 2 when it executes */
  li a1, 1
  li a2, 2
  pred_pair 1, 0x001, 0x7fe, 10
  pred_pair 2, 0x002, 0x7fd, 11
  pred_pair 3, 0x004, 0x7fb, 12
  pred_pair 4, 0x008, 0x7f7, 13
  pred_pair 5, 0x010, 0x7ef, 14
  pred_pair 6, 0x020, 0x7df, 15
  pred_pair 7, 0x040, 0x7bf, 16
  pred_pair 8, 0x080, 0x77f, 17
  dyn_pair 9, 0, 7, 18
  dyn_pair 10, -1, 7, 19
  dyn_pair 12, 7, 0, 21
  dyn_pair 13, 7, -1, 22
  /* V of a0: set by a saturating ADDS.H into a0, cleared by any other write */
  li a3, 0x7fff7fff
  od_simd 0, 2, 10, 13, 13   /* a0 = 0x7fff7fff, V */
  od_simd 0, 0, 10, 11, 12, 11
  check a0, 3, 20
  li a0, 7
  od_simd 0, 0, 10, 11, 12, 11
  check a0, 7, 120
  od_simd 0, 0, 10, 11, 12, 14
  check a0, 3, 23
  od_simd 0, 2, 10, 13, 13   /* V again */
  od_simd 0, 0, 10, 11, 12, 14
  check_eq a0, a3, 123
  /* flag forwarding: a compare feeds the predicate of the next instruction */
  li a0, 0
  cmpi 0, 7, 11, 1           /* f7 = (1 == 1) */
  od_simd 0, 0, 10, 11, 12, 8
  check a0, 3, 30
  cmpi 1, 7, 11, 1           /* f7 = 0 */
  od_simd 0, 0, 10, 10, 12, 8
  check a0, 3, 31
  /* a SIMD result's Z feeds the next predicate on the same register */
  od_simd 0, 1, 13, 11, 11   /* a3 = 1 - 1 = 0: Z(a3) */
  od_simd 0, 0, 13, 11, 12, 9
  check a3, 3, 32            /* executed: a3 = 3, Z(a3) clear */
  od_simd 0, 0, 13, 13, 12, 9
  check a3, 3, 33            /* not executed */
  /* flags of another register through FGET: f6 = N(a1), f5 = Z(a4 = 0) */
  li a4, 0
  fget 1, 6, 11              /* N(a1 = 1) = 0 */
  fget 0, 5, 14              /* Z(a4) = 1 */
  li a0, 0
  od_simd 0, 0, 10, 11, 12, 7
  check a0, 0, 37            /* f6 clear: not executed */
  od_simd 0, 0, 10, 11, 12, 6
  check a0, 3, 38            /* f5 set: executed */
  /* an accumulator's N feeds a predicate on that accumulator one cycle later */
  li t0, -1
  acc_wlo 2, 5               /* a2 = -1: N(a2) */
  acc_wlo 2, 11, 10          /* under N(a2): a2 = 1 */
  acc_wlo 2, 5, 10           /* N(a2) clear: not executed */
  acc_ext 10, 2, 0
  check a0, 1, 34
  acc_clr 2                  /* Z(a2) */
  fget 0, 4, 2, 1            /* f4 = Z(a2) */
  fget 1, 3, 2, 1            /* f3 = N(a2) = 0 */
  li a0, 0
  od_simd 0, 0, 10, 11, 12, 5
  check a0, 3, 35
  od_simd 0, 0, 10, 10, 12, 4
  check a0, 3, 135
  /* a pointer load's flags feed the next predicate on the loaded register */
  la s2, xbuf
  pset 0, 18
  plw 14, 0, 0               /* a4 = 0x11111111: not Z, not N */
  od_simd 0, 0, 14, 14, 12, 12
  li t0, 0x11111113
  check_eq a4, t0, 36

  /* predicated off (f1 clear) instructions of every kind: no effect at all */
  li t0, 0x1fd               /* f1 clear, Z set, every other static flag set */
  csrw OD_CSR_DSPFLAGS, t0
  li t0, 1000
  acc_wlo 1, 5
  li t0, 0x1fd
  csrw OD_CSR_DSPFLAGS, t0
  li a1, 0x00010001
  mac2_h 1, 11, 11, 2
  od_mac 1, 3, 1, 11, 11, 2
  acc_clr 1, 2
  acc_wlo 1, 11, 2
  acc_whi 1, 11, 2
  acc_sra 1, 3, 2
  acc_sll 1, 3, 2
  acc_add 1, 1, 2
  li a0, 77
  acc_ext 10, 1, 0, 0, 0, 0, 2
  check a0, 77, 40
  od_simd 0, 0, 10, 11, 11, 2
  check a0, 77, 41
  cmpi 0, 0, 11, 0, 2        /* would clear f0 */
  od_flop 5, 3, 0, 0, 2      /* would clear f3 */
  od_flop 4, 1, 0, 0, 2      /* would set f1 */
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x1fd, 42        /* Z, N, V and the static flags unchanged */
  /* pointers: p1 misaligned in X, p5 in Y; predicated-off accesses neither trap nor move */
  la s2, xbuf
  addi s3, s2, 2
  la s4, ybuf
  li s5, 4
  pset 1, 19
  mset 1, 21
  pset 5, 20
  mset 5, 21
  pset 0, 18
  mset 0, 21
  li a0, 77
  li a1, 88
  plw 10, 1, 1, 0, 2         /* misaligned: would trap */
  plh 10, 1, 2, 0, 2
  plw 10, 0, 1, 0, 2
  plw 10, 0, 3, 21, 2
  plxy 10, 11, 0, 1, 3, 2
  psw 0, 21, 1, 2
  psh 0, 21, 2, 2
  pset 0, 0, 2
  mset 0, 0, 2
  bset 0, 0, 2
  lset 0, 0, 2
  pmode 0, 21, 2
  pget 10, 0, 2
  check a0, 77, 43
  check a1, 88, 44
  pget 12, 1
  check_eq a2, s3, 45
  pget 12, 0
  check_eq a2, s2, 46
  pget 12, 5
  check_eq a2, s4, 47
  lw a2, 0(s2)
  li t0, 0x11111111
  check_eq a2, t0, 48
  /* enabled again (f0 set): the same loads and stores take effect */
  plxy 10, 11, 0, 1, 3, 1
  li t0, 0x11111111
  check_eq a0, t0, 49
  li t0, 0x55555555
  check_eq a1, t0, 50
  psw 0, 21, 1, 1            /* [p0] = 4, p0 += 4 */
  lw a2, 4(s2)
  check a2, 4, 51
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x1fd, 52        /* PLXY writes the flags of a0 and a1 only; PSW none */
  csrw OD_CSR_DSPFLAGS, zero
  .option pop
  pass
