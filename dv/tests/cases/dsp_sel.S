/* Lane compare into the lane mask and select under it: CMPL.cond.B and CMPL.cond.H with every
 * condition (signed and unsigned order at the lane limits, TST) write f4..f7 and leave
 * f0..f3; SEL.B takes each byte from rs1 or rs2 under the mask, right behind the CMPL
 * (forwarded from E2), at distance 2 (from W) and later (branch file); a halfword minimum
 * from CMPL.LT.H and SEL.B; a mask edited with FNOT and FAND; SEL.B and CMPL under false
 * predicates; reserved CMPL encodings. Expected values follow the specification's custom-1
 * and custom-2 tables; the scoreboard compares every instruction with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

/* CMPL.cond: f3 4 (bytes) or 5 (halfwords), cond, rs1, rs2 */
.macro cmpl f3, cond, a, b, p=0
  od_xr 0x5B, \f3, \cond, 4, \a, \b, \p
.endm
/* SEL.B rd, rs1, rs2 */
.macro sel_b rd, a, b, p=0
  od_xr 0x2B, 1, 7, \rd, \a, \b, \p
.endm
/* fails with code unless the lane mask f7..f4 is m */
.macro check_mask m, code
  csrr t5, OD_CSR_DSPFLAGS
  srli t5, t5, 4
  andi t5, t5, 15
  check t5, \m, \code
.endm

  od_skip_handler handler

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  csrw OD_CSR_DSPFLAGS, zero
  /* bytes b3..b0: a1 = 80 7f 01 ff, a2 = 7f 80 01 00 */
  li a1, 0x807f01ff
  li a2, 0x7f800100
  cmpl 4, 0, 11, 12          /* EQ: lane 1 */
  check_mask 0b0010, 1
  cmpl 4, 1, 11, 12          /* NE */
  check_mask 0b1101, 2
  cmpl 4, 2, 11, 12          /* LT signed: -128 < 127, 127 < -128 no, 1 < 1 no, -1 < 0 */
  check_mask 0b1001, 3
  cmpl 4, 3, 11, 12          /* GE signed */
  check_mask 0b0110, 4
  cmpl 4, 4, 11, 12          /* LTU: 0x80 < 0x7f no, 0x7f < 0x80, no, 0xff < 0 no */
  check_mask 0b0100, 5
  cmpl 4, 5, 11, 12          /* GEU */
  check_mask 0b1011, 6
  cmpl 4, 6, 11, 12          /* TST: 80&7f 0, 7f&80 0, 01&01, ff&00 0 */
  check_mask 0b0010, 7
  /* halfwords: a1 = 807f 01ff, a2 = 7f80 0100 */
  cmpl 5, 2, 11, 12          /* LT signed: 0x807f < 0x7f80 yes; 0x01ff < 0x0100 no */
  check_mask 0b1100, 8
  cmpl 5, 4, 11, 12          /* LTU: 0x807f < 0x7f80 no; 0x01ff < 0x0100 no */
  check_mask 0b0000, 9
  cmpl 5, 3, 12, 11          /* GE signed of a2, a1: 0x7f80 >= 0x807f; 0x0100 >= 0x01ff no */
  check_mask 0b1100, 10
  /* f0..f3 are not written by CMPL */
  od_flop 4, 1, 0, 0         /* FSET f1 */
  cmpl 4, 0, 11, 11          /* all lanes equal */
  csrr t0, OD_CSR_DSPFLAGS
  andi t0, t0, 0xff
  check t0, 0xf2, 11

  /* ---- SEL.B right behind the CMPL, then at distance 2 and 3 */
  li a3, 0x11223344
  li a4, 0x55667788
  cmpl 4, 0, 11, 12          /* mask 0010 */
  sel_b 10, 13, 14
  li t1, 0x55663388
  check_eq a0, t1, 20
  cmpl 4, 1, 11, 12          /* mask 1101 */
  nop
  sel_b 10, 13, 14
  li t1, 0x11227744
  check_eq a0, t1, 21
  cmpl 4, 6, 11, 12          /* mask 0010 */
  nop
  nop
  sel_b 10, 13, 14
  li t1, 0x55663388
  check_eq a0, t1, 22
  /* halfword minimum: CMPL.LT.H a, b then SEL.B a, b */
  li a3, 0x8000ffff          /* -32768, -1 */
  li a4, 0x7fff0005          /* 32767, 5 */
  cmpl 5, 2, 13, 14
  sel_b 10, 13, 14
  li t1, 0x8000ffff
  check_eq a0, t1, 23
  cmpl 5, 2, 14, 13
  sel_b 10, 14, 13
  check_eq a0, t1, 24
  /* the mask edited by flag logic: f4 = !f4, f7 = f7 & f6 */
  cmpl 4, 3, 11, 12          /* GE signed: 0110 */
  od_flop 3, 4, 4, 0         /* f4 = !f4: 0111 */
  od_flop 0, 7, 7, 6         /* f7 = f7 & f6 = 0 */
  check_mask 0b0111, 25
  li a3, 0x11223344
  li a4, 0x55667788
  sel_b 10, 13, 14
  li t1, 0x55223344
  check_eq a0, t1, 26

  /* ---- predicated off: SEL.B under f0 (clear) keeps rd; CMPL under !Z(x[rs1]) keeps f4..f7 */
  li a0, 0x0badcafe
  sel_b 10, 13, 14, 1
  li t1, 0x0badcafe
  check_eq a0, t1, 27
  li a5, 0
  cmpl 4, 0, 15, 15, 12      /* flag register a5 = 0: !Z false */
  check_mask 0b0111, 28
  cmpl 4, 0, 15, 15, 9       /* under Z(a5): all equal */
  check_mask 0b1111, 29
  /* SEL.B under its destination's Z: a0 = 0 */
  li a0, 0
  sel_b 10, 13, 14, 9
  check_eq a0, a3, 30        /* mask 1111: rs1 */

  /* ---- reserved encodings */
  illegal_xr 0x5B, 4, 7, 4, 11, 12, 0, 40    /* CMPL.B cond 7 */
  illegal_xr 0x5B, 5, 0, 0, 11, 12, 0, 41    /* CMPL.H with rd-field 0 */
  illegal_xr 0x5B, 4, 0, 5, 11, 12, 1, 42    /* rd-field 5, under a false predicate */
  illegal_xr 0x5B, 6, 0, 4, 11, 12, 0, 43    /* custom-2 funct3 110 */
  illegal_xr 0x5B, 7, 0, 4, 11, 12, 0, 44    /* custom-2 funct3 111 */
  csrw OD_CSR_DSPFLAGS, zero
  .option pop
  pass
