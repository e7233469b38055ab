/* Reserved encodings of the Q31 and added DSP forms: each is an illegal instruction (cause 2)
 * with no side effect, also under a false predicate (legality is decided before E1):
 * custom-0 funct3 010 sub 7, ACC.RND with rounding 11 or a nonzero rs1-field[4:2], ACC.EXT.P
 * with rs2-field[0] = 1 or rounding 11, funct3 011 sub 5..7, rd[4:2] != 0 on an accumulator
 * form, funct3 110 and 111 sub 7; custom-1 CLS with rs2-field 2, UNPK with rs2-field 4,
 * SRARI.H with rs2-field[4] = 1, funct3 110 sub 7; predicate 15. Encodings follow the
 * specification's custom-0 and custom-1 tables; the scoreboard compares every trap with the
 * reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .text
  .balign 4
od_skip_handler handler


TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x40000000
  li a2, 0x00020001
  la t0, handler
  csrw mtvec, t0
  li t1, 0x55
  acc_wlo 0, 6               /* a0 = 0x55: no illegal form may change it */
  od_flop 5, 0, 0, 0         /* FCLR f0: predicate 1 is false */
  /* custom-0 */
  illegal_xr 0x0B, 2, 7, 0, 0, 0, 0, 1       /* funct3 010 sub 7 */
  illegal_xr 0x0B, 2, 6, 0, 3, 16, 0, 2      /* ACC.RND rounding 11 */
  illegal_xr 0x0B, 2, 6, 0, 5, 16, 0, 3      /* ACC.RND rs1-field[4:2] != 0 */
  illegal_xr 0x0B, 2, 6, 0, 3, 16, 1, 4      /* the same under a false predicate */
  illegal_xr 0x0B, 3, 2, 10, 16, 0x0d, 0, 5  /* ACC.EXT.P k = 1 */
  illegal_xr 0x0B, 3, 2, 10, 16, 0x18, 0, 6  /* ACC.EXT.P rounding 11 */
  illegal_xr 0x0B, 3, 5, 10, 11, 12, 0, 7    /* funct3 011 sub 5 */
  illegal_xr 0x0B, 3, 6, 10, 11, 12, 0, 8
  illegal_xr 0x0B, 3, 7, 10, 11, 12, 1, 9
  illegal_xr 0x0B, 4, 0, 4, 11, 12, 0, 10    /* MACWL.Q with rd = 4 */
  illegal_xr 0x0B, 5, 7, 8, 11, 12, 0, 11    /* MACCWHS.Q with rd = 8 */
  illegal_xr 0x0B, 6, 4, 16, 11, 12, 0, 12   /* MACWW.Q with rd = 16 */
  illegal_xr 0x0B, 6, 7, 0, 11, 12, 0, 13    /* funct3 110 sub 7 */
  illegal_xr 0x0B, 7, 7, 0, 11, 12, 0, 14    /* funct3 111 sub 7 */
  illegal_xr 0x0B, 7, 7, 0, 11, 12, 1, 15    /* the same under a false predicate */
  illegal_xr 0x0B, 6, 0, 0, 11, 12, 15, 16   /* DOT4.BUU with predicate 15 */
  illegal_xr 0x0B, 3, 3, 10, 11, 12, 15, 17  /* MULHR.WQ with predicate 15 */
  /* custom-1 */
  illegal_xr 0x2B, 4, 4, 10, 11, 2, 0, 20    /* CLS with rs2-field 2 */
  illegal_xr 0x2B, 4, 4, 10, 11, 31, 0, 21
  illegal_xr 0x2B, 4, 5, 10, 11, 4, 0, 22    /* UNPK with rs2-field 4 */
  illegal_xr 0x2B, 4, 5, 10, 11, 4, 1, 23    /* the same under a false predicate */
  illegal_xr 0x2B, 5, 4, 10, 11, 16, 0, 24   /* SRARI.H with rs2-field[4] = 1 */
  illegal_xr 0x2B, 5, 5, 10, 11, 17, 0, 25   /* SRARCI.H with rs2-field[4] = 1 */
  illegal_xr 0x2B, 6, 7, 10, 11, 12, 0, 26   /* funct3 110 sub 7 */
  illegal_xr 0x2B, 7, 0, 10, 11, 12, 15, 27  /* ADDUS.B with predicate 15 */
  /* the accumulator kept its value */
  acc_ext 10, 0, 0
  check a0, 0x55, 30
  /* legal neighbours execute: ACC.RND rounding 10, ACC.EXT.P k = 2, CLS.H, UNPKU.BH */
  li s11, 0
  acc_rnd 0, 4, 2            /* 0x55 = 5.3125 x 16: to 0x50 */
  acc_ext_p 10, 2, 0
  od_simd 4, 4, 10, 11, 1    /* CLS.H of 0x4000_0000: {0, 15} */
  check a0, 0x0000000f, 31
  od_simd 4, 5, 10, 11, 3    /* UNPKU.BH: {0x0040, 0x0000} */
  check a0, 0x00400000, 32
  acc_ext 10, 0, 0
  check a0, 0x50, 33
  check s11, 0, 34
  .option pop
  pass
