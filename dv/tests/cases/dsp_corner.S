/* A MAC in E2 feeding a predicated instruction in the paired slot. The MAC's flags (those of
 * its accumulator) are known at W: a predicate on that accumulator's Z, N or V, or an FGET of
 * them, right behind the MAC waits one cycle and then takes the flags forwarded from the MAC
 * in W, while its partner in the pair issues with it. Cases: MAC then FGET into a static flag
 * that predicates a SIMD, ACC.EXT, pointer load, dual load and pointer store (each true and
 * false), paired with an independent instruction in the other slot; a MAC predicated on its
 * own accumulator's N; a MAC chain on one accumulator with a predicated-off MAC in the middle
 * (the accumulator forwarding skips it); ACC.EXT predicated on its GPR destination's Z; a
 * predicate on a static flag written by a compare paired with the MAC (no wait); and
 * saturating MACs whose V stops a MAC predicated on NV of the same accumulator. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 8
xbuf:
  .word 0x11, 0x22, 0x33, 0x44
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x55, 0x66, 0x77, 0x88

TEST_BEGIN
  .option push
  .option norvc
  la s2, xbuf
  la s3, ybuf
  li t0, 4
  pset 0, 18
  mset 0, 5
  pset 4, 19
  mset 4, 5
  li a1, 0x00010001
  li a2, 0xffff0000          /* h1 = -1: MAC2.H of a1, a2 gives -1 */
  /* MAC sets N(a0): FGET in the next cycle takes it, paired with an ADDI; the SIMD
   * predicated on f0 executes */
  acc_clr 0
  li a0, 0
  mac2_h 0, 11, 12
  fget 1, 0, 0, 1            /* f0 = N(a0) */
  addi a5, a5, 1
  od_simd 0, 0, 10, 11, 11, 1
  check a0, 0x00020002, 1
  /* MAC clears N (acc back to 0, Z): the SIMD predicated on f0 is off */
  od_mac 0, 1, 0, 11, 12     /* MSU: acc = 0 */
  fget 1, 0, 0, 1
  addi a5, a5, 1
  od_simd 0, 0, 10, 11, 11, 1
  check a0, 0x00020002, 2
  /* Z of an accumulator through FGET predicates ACC.EXT: on Z executes, on !Z does not */
  li a3, 55
  mac2_h 1, 11, 11           /* acc1 = 2: not Z */
  fget 0, 1, 1, 1            /* f1 = Z(a1) */
  acc_ext 13, 1, 0, 0, 0, 0, 2
  check a3, 55, 3
  acc_clr 1                  /* Z */
  fget 0, 1, 1, 1
  acc_ext 13, 0, 0, 0, 0, 0, 2
  addi a5, a5, 1
  check a3, 0, 4
  /* ACC.EXT predicated on its GPR destination: Z(a3) after a3 = 0 */
  mac2_h 1, 11, 11           /* acc1 = 2 */
  acc_ext 13, 1, 0, 0, 0, 0, 9
  check a3, 2, 18
  acc_ext 13, 0, 0, 0, 0, 0, 9   /* Z(a3) clear: off */
  check a3, 2, 19
  /* MAC then a predicated MAC on the same accumulator (N set: executes) */
  acc_clr 2
  mac2_h 2, 11, 12           /* -1 */
  mac2_h 2, 11, 11, 10       /* += 2 if N(a2) */
  acc_ext 13, 2, 0
  check a3, 1, 5
  /* chain with a predicated-off MAC in the middle */
  mac2_h 2, 11, 11           /* 3 */
  mac2_h 2, 11, 11, 10       /* N clear: off */
  mac2_h 2, 11, 11           /* 5 */
  acc_ext 13, 2, 0
  check a3, 5, 6
  /* MAC (N) through FGET feeding a predicated pointer load, dual load and pointer store,
   * each paired with a MAC in the other slot */
  li a0, 0
  li a4, 0
  mac2_h 3, 11, 12           /* -1: N */
  fget 1, 2, 3, 1            /* f2 = N(a3) */
  plw 10, 0, 1, 0, 3         /* executes: 0x11, p0 += 4 */
  mac2_h 1, 11, 11
  check a0, 0x11, 7
  fget 1, 2, 1, 1            /* f2 = N(a1): acc1 = 4, clear */
  plxy 10, 14, 0, 0, 3, 3    /* off */
  mac2_h 3, 11, 11
  check a0, 0x11, 8
  check a4, 0, 9
  mac2_h 3, 11, 12           /* acc3 = -1 + 2 - 1 = 0: Z */
  fget 0, 2, 3, 1            /* f2 = Z(a3) */
  psw 0, 11, 1, 3            /* executes: [xbuf + 4] = a1, p0 += 4 */
  mac2_h 1, 11, 11
  lw t1, 4(s2)
  check_eq t1, a1, 10
  mac2_h 3, 11, 12           /* -1: not Z */
  fget 0, 2, 3, 1
  psw 0, 11, 1, 3            /* off */
  lw t1, 8(s2)
  check t1, 0x33, 11
  pget 10, 0
  addi t1, s2, 8
  check_eq a0, t1, 12
  /* a compare paired with the MAC: the predicate on its static flag needs no wait */
  li a0, 0
  cmpi 0, 3, 11, 1           /* f3 = (a1 == 1): no */
  mac2_h 0, 11, 11
  od_simd 0, 0, 10, 11, 11, 4
  check a0, 0, 13
  cmpi 1, 3, 11, 1           /* f3 = 1 */
  mac2_h 0, 11, 11
  od_simd 0, 0, 10, 11, 11, 4
  check a0, 0x00020002, 14
  /* saturating MAC: V of the accumulator stops a MAC predicated on its NV, and FGET of it
   * predicates a SIMD */
  li t0, 0x7fff7fff
  acc_clr 0
  od_mac 1, 0, 0, 5, 5
  od_mac 1, 0, 0, 5, 5       /* saturates: V(a0) */
  od_mac 1, 2, 0, 11, 11, 14 /* MUL2S.H under NV(a0): off */
  acc_ext 13, 0, 0
  li t1, 0x7fffffff
  check_eq a3, t1, 20
  fget 2, 0, 0, 1            /* f0 = V(a0) */
  od_simd 0, 0, 10, 11, 11, 1
  check a0, 0x00020002, 15
  li a0, 0
  od_mac 1, 2, 0, 11, 11     /* MUL2S.H, no saturation: V clear */
  fget 2, 0, 0, 1
  od_simd 0, 0, 10, 11, 11, 1
  check a0, 0, 16
  od_mac 1, 2, 0, 11, 11, 14 /* under NV(a0): executes */
  acc_ext 13, 0, 0
  check a3, 2, 17
  csrw OD_CSR_DSPSTAT, zero
  .option pop
  pass
