/* A MAC in E2 feeding a predicated instruction in the paired slot. The MAC's dynamic flags
 * are known at W: a predicate on Z, N or V right behind the MAC waits one cycle and then takes
 * the flags forwarded from the MAC in W, while its partner in the pair issues with it.
 * Cases: MAC then a predicated SIMD, ACC.EXT, MAC, pointer load, dual load and pointer store
 * (each true and false), paired with an independent instruction in the other slot; a MAC
 * chain on one accumulator with a predicated-off MAC in the middle (the accumulator
 * forwarding skips it); a predicate on a static flag written by a compare paired with the
 * MAC (no wait); and saturating MACs whose V feeds a predicated instruction. */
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
  /* MAC sets N; the predicated (N) SIMD in the next cycle executes, paired with an ADDI */
  acc_clr 0
  li a0, 0
  mac2_h 0, 11, 12
  od_simd 0, 0, 10, 11, 11, 10
  addi a5, a5, 1
  check a0, 0x00020002, 1
  /* MAC clears N (acc back to 0, Z): the predicated (N) SIMD is off */
  od_mac 0, 1, 0, 11, 12     /* MSU: acc = 0 */
  od_simd 0, 0, 10, 11, 11, 10
  addi a5, a5, 1
  check a0, 0x00020002, 2
  /* Z after the MSU: ACC.EXT predicated on Z executes, on !Z does not */
  li a3, 55
  mac2_h 1, 11, 11           /* acc1 = 2: not Z */
  acc_ext 13, 1, 0, 0, 0, 0, 9
  check a3, 55, 3
  acc_clr 1                  /* Z */
  acc_ext 13, 0, 0, 0, 0, 0, 9
  addi a5, a5, 1
  check a3, 0, 4
  /* MAC then a predicated MAC on the same accumulator (N set: executes) */
  acc_clr 2
  mac2_h 2, 11, 12           /* -1 */
  mac2_h 2, 11, 11, 10       /* += 2 if N */
  acc_ext 13, 2, 0
  check a3, 1, 5
  /* chain with a predicated-off MAC in the middle */
  mac2_h 2, 11, 11           /* 3 */
  mac2_h 2, 11, 11, 10       /* N clear: off */
  mac2_h 2, 11, 11           /* 5 */
  acc_ext 13, 2, 0
  check a3, 5, 6
  /* MAC (N) feeding a predicated pointer load, dual load and pointer store paired with a
   * MAC in the other slot */
  li a0, 0
  li a4, 0
  mac2_h 3, 11, 12           /* -1: N */
  plw 10, 0, 1, 0, 10        /* executes: 0x11, p0 += 4 */
  mac2_h 1, 11, 11
  check a0, 0x11, 7
  plxy 10, 14, 0, 0, 3, 10   /* N of the MAC2.H above (acc1 = 2): clear, off */
  mac2_h 3, 11, 11
  check a0, 0x11, 8
  check a4, 0, 9
  mac2_h 3, 11, 12           /* acc3 = -1 + 2 - 1 = 0: Z */
  psw 0, 11, 1, 9            /* executes: [xbuf + 4] = a1, p0 += 4 */
  mac2_h 1, 11, 11
  lw t1, 4(s2)
  check_eq t1, a1, 10
  mac2_h 3, 11, 12           /* -1: not Z */
  psw 0, 11, 1, 9            /* off */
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
  /* saturating MAC: V feeds the next predicate */
  li t0, 0x7fff7fff
  acc_clr 0
  od_mac 1, 0, 0, 5, 5
  od_mac 1, 0, 0, 5, 5       /* saturates: V */
  od_simd 0, 0, 10, 11, 11, 11
  check a0, 0x00020002, 15
  li a0, 0
  od_mac 1, 2, 0, 11, 11     /* MUL2.H, no saturation: V clear */
  od_simd 0, 0, 10, 11, 11, 11
  check a0, 0, 16
  od_simd 0, 0, 10, 11, 11, 14
  check a0, 0x00020002, 17
  csrw OD_CSR_DSPSTAT, zero
  .option pop
  pass
