/* MAC unit (custom-0): every multiply-accumulate operation, plain and saturating, the
 * accumulator operations, ACC.EXT with each rounding mode, 32- and 16-bit results with and
 * without saturation, back-to-back chains into one accumulator (forwarding inside the MAC
 * unit), guard-bit overflow past the 32-bit range in both directions, and the dynamic flags
 * and sticky saturation they set. Expected values follow the specification's custom-0 table;
 * the scoreboard compares every result with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPSTAT, zero
  li a1, 0x7fff0001          /* h1 = 32767, h0 = 1 */
  li a2, 0x00020003          /* h1 = 2, h0 = 3 */
  /* MAC2.H twice, back to back: 2 * (32767 * 2 + 1 * 3) */
  acc_clr 0
  mac2_h 0, 11, 12
  mac2_h 0, 11, 12
  acc_ext 10, 0, 0
  check a0, 131074, 1
  /* MSU2.H: 131074 - 65537 */
  od_mac 0, 1, 0, 11, 12
  acc_ext 10, 0, 0
  check a0, 65537, 2
  /* MUL2.H into a1 */
  od_mac 0, 2, 1, 11, 12
  acc_ext 10, 1, 0
  check a0, 65537, 3
  /* Q15: MUL2.HQ 0.25 * 0.5 + 0.5 * 0.5 = 0.375 in Q31 */
  li a3, 0x20004000
  li a4, 0x40004000
  od_mac 0, 5, 2, 13, 14
  acc_ext 10, 2, 0
  check a0, 0x30000000, 4
  /* two more MAC2.HQ: 0.375 * 3 = 1.125, past the 32-bit range into the guard bits */
  mac2_hq 2, 13, 14
  mac2_hq 2, 13, 14
  acc_ext 10, 2, 0, 0, 1     /* saturated to 2^31 - 1 */
  check a0, 0x7fffffff, 5
  acc_ext 10, 2, 0, 0, 0     /* low 32 bits */
  check a0, 0x90000000, 6
  acc_ext 10, 2, 16, 0, 0    /* >>> 16 keeps the guard bits: 0x90000000 >> 16 */
  check a0, 0x9000, 7
  csrr a0, OD_CSR_DSPSTAT    /* the saturating extract set V and SV */
  check a0, 1, 8
  /* MSU2.HQ and MAC2.HQ of negative products below -2^31 */
  od_mac 0, 4, 2, 13, 14     /* 1.125 - 0.375 */
  od_mac 0, 4, 2, 13, 14
  od_mac 0, 4, 2, 13, 14
  od_mac 0, 4, 2, 13, 14
  od_mac 0, 4, 2, 13, 14
  od_mac 0, 4, 2, 13, 14     /* 1.125 - 6 * 0.375 = -1.125 */
  acc_ext 10, 2, 0, 0, 1
  check a0, 0x80000000, 9
  acc_ext 10, 2, 0, 0, 0
  check a0, 0x70000000, 10
  /* DOT4.B and DOT4.BSU: bytes a = (-1, 2, 127, -128), b = (4, 3, 2, 2) */
  li a5, 0x807f02ff
  li a6, 0x02020304
  acc_clr 3
  od_mac 0, 6, 3, 15, 16
  acc_ext 10, 3, 0
  check a0, 0, 11
  od_mac 0, 7, 3, 15, 16     /* unsigned a: 255*4 + 2*3 + 127*2 + 128*2 */
  acc_ext 10, 3, 0
  check a0, 1536, 12
  /* saturating accumulate: every sub, chained; the result stays in the 32-bit range */
  li a7, 0x7fff7fff
  acc_clr 1
  od_mac 1, 0, 1, 17, 17
  od_mac 1, 0, 1, 17, 17     /* 2 * 2 * 32767^2 = 4294705156: saturates */
  acc_ext 10, 1, 0
  check a0, 0x7fffffff, 13
  od_mac 1, 1, 1, 17, 17
  od_mac 1, 2, 1, 17, 17
  od_mac 1, 3, 1, 17, 17
  od_mac 1, 4, 1, 17, 17
  od_mac 1, 5, 1, 17, 17
  od_mac 1, 6, 1, 17, 17
  od_mac 1, 7, 1, 17, 17
  od_mac 1, 1, 1, 17, 17
  od_mac 1, 1, 1, 17, 17
  od_mac 1, 1, 1, 17, 17
  od_mac 1, 1, 1, 17, 17
  acc_ext 10, 1, 0
  check a0, 0x80000000, 14
  /* accumulator operations */
  li t0, -5
  acc_wlo 0, 5               /* a0 = -5, sign-extended to 40 bits */
  acc_ext 10, 0, 0
  check a0, -5, 15
  li t1, 0x12
  acc_whi 0, 6               /* acc[39:32] = 0x12 */
  acc_ext 10, 0, 8           /* (0x12fffffffb >> 8) low 32 */
  check a0, 0x12ffffff, 16
  acc_sra 0, 4
  acc_ext 10, 0, 0
  check a0, 0x2fffffff, 17
  acc_sll 0, 12              /* wraps in 40 bits */
  acc_ext 10, 0, 0
  check a0, 0xfffff000, 18
  li t2, 100
  acc_wlo 1, 7
  acc_add 1, 1               /* a1 += a1 */
  acc_add 1, 1
  acc_ext 10, 1, 0
  check a0, 400, 19
  acc_add 0, 1               /* a0 += a1 */
  acc_clr 2
  acc_add 2, 0
  acc_ext 10, 2, 0
  check a0, 0xfffff190, 20
  /* ACC.EXT rounding: 5 >> 1 = 2.5, 7 >> 1 = 3.5, -3 >> 1 = -1.5 */
  li t0, 5
  acc_wlo 3, 5
  acc_ext 10, 3, 1, 0
  check a0, 2, 21
  acc_ext 10, 3, 1, 1
  check a0, 3, 22
  acc_ext 10, 3, 1, 2
  check a0, 2, 23
  li t0, 7
  acc_wlo 3, 5
  acc_ext 10, 3, 1, 2
  check a0, 4, 24
  acc_ext 10, 3, 1, 1
  check a0, 4, 25
  li t0, -3
  acc_wlo 3, 5
  acc_ext 10, 3, 1, 0
  check a0, -2, 26
  acc_ext 10, 3, 1, 1
  check a0, -1, 27
  acc_ext 10, 3, 1, 2
  check a0, -2, 28
  /* 16-bit results: clamp or wrap */
  li t0, 0x12345
  acc_wlo 3, 5
  acc_ext 10, 3, 0, 0, 1, 1
  check a0, 0x7fff, 29
  acc_ext 10, 3, 0, 0, 0, 1
  check a0, 0x2345, 30
  li t0, -40000
  acc_wlo 3, 5
  acc_ext 10, 3, 0, 0, 1, 1
  check a0, 0xffff8000, 31
  acc_ext 10, 3, 2, 1, 1, 1  /* -10000 fits */
  check a0, -10000, 32
  /* the dynamic flags of MAC results: N from bit 39, Z of the 40-bit value */
  acc_clr 0
  csrr a0, OD_CSR_DSPFLAGS
  andi a0, a0, 0x700
  check a0, 0x100, 33        /* Z */
  li t0, -1
  acc_wlo 0, 5
  csrr a0, OD_CSR_DSPFLAGS
  andi a0, a0, 0x700
  check a0, 0x200, 34        /* N */
  /* a long chain into one accumulator, then ACC.EXT right behind it */
  li t0, 0x00010001
  li t1, 0x00030002
  acc_clr 1
  .rept 16
  mac2_h 1, 5, 6             /* += 5 */
  .endr
  acc_ext 10, 1, 0
  check a0, 80, 35
  /* alternating accumulators, each chain forwarding inside the MAC unit */
  acc_clr 0
  acc_clr 1
  .rept 8
  mac2_h 0, 5, 6
  mac2_h 1, 6, 6             /* += 13 */
  .endr
  acc_ext 10, 0, 0
  acc_ext 11, 1, 0
  check a0, 40, 36
  check a1, 104, 37
  /* ACC.EXT into x0 changes no register but sets the flags */
  acc_ext 0, 1, 0
  csrw OD_CSR_DSPSTAT, zero
  .option pop
  pass
