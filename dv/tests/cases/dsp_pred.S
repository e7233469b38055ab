/* Branch file and predication: compares (register and immediate, every condition) and flag
 * logic into the static flags, DSPFLAGS and DSPSTAT reads and writes, every predicate code
 * with a true and a false outcome, and a predicated-off instruction of every kind (MAC,
 * accumulator operation, ACC.EXT, SIMD, compare, flag operation, pointer load with
 * post-modify from a misaligned pointer, pointer store, dual X/Y load, pointer set-up, PGET):
 * it retires with no register, accumulator, flag, pointer or memory change and no trap.
 * Flags written in E1 (compares, SIMD) feed the next instruction's predicate; flags of a MAC
 * or a pointer load feed it one cycle later. Expected values follow the specification's
 * branch-file rules. */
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

/* pred_pair p, on, off: with DSPFLAGS = on the predicate p is true, with off it is false */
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
  /* the flag register: static flags and Z, N, V written and read back */
  li t0, 0x7ff
  csrw OD_CSR_DSPFLAGS, t0
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0x7ff, 4
  li t0, 0xfffff8a5
  csrw OD_CSR_DSPFLAGS, t0
  csrr a0, OD_CSR_DSPFLAGS
  check a0, 0xa5, 5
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
  pred_pair 9, 0x100, 0x6ff, 18
  pred_pair 10, 0x200, 0x5ff, 19
  pred_pair 11, 0x400, 0x3ff, 20
  pred_pair 12, 0x6ff, 0x100, 21
  pred_pair 13, 0x5ff, 0x200, 22
  pred_pair 14, 0x3ff, 0x400, 23
  /* flag forwarding: a compare feeds the predicate of the next instruction */
  li a0, 0
  cmpi 0, 7, 11, 1           /* f7 = (1 == 1) */
  od_simd 0, 0, 10, 11, 12, 8
  check a0, 3, 30
  cmpi 1, 7, 11, 1           /* f7 = 0 */
  od_simd 0, 0, 10, 10, 12, 8
  check a0, 3, 31
  /* a SIMD result's Z feeds the next predicate */
  od_simd 0, 1, 13, 11, 11   /* 1 - 1 = 0: Z */
  od_simd 0, 0, 10, 10, 12, 9
  check a0, 5, 32
  od_simd 0, 0, 13, 11, 11   /* 2: not Z */
  od_simd 0, 0, 10, 10, 12, 9
  check a0, 5, 33
  /* a MAC's N feeds the next predicate (one stall); that SIMD result clears N again */
  li t0, -1
  acc_wlo 2, 5               /* N */
  od_simd 0, 0, 10, 10, 12, 10
  od_simd 0, 0, 10, 10, 12, 10
  check a0, 7, 34
  acc_clr 2                  /* Z */
  od_simd 0, 0, 10, 10, 12, 10
  check a0, 7, 35
  /* a pointer load's flags feed the next predicate */
  la s2, xbuf
  pset 0, 18
  plw 14, 0, 0               /* 0x11111111: not Z, not N */
  od_simd 0, 0, 10, 10, 12, 12
  check a0, 9, 36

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
  check a0, 0x0fd, 52        /* PLXY cleared Z (0x11111111); PSW writes no flag */
  csrw OD_CSR_DSPFLAGS, zero
  .option pop
  pass
