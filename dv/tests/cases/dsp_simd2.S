/* Packed SIMD and saturating ALU (custom-1), the added forms: CLS.W and CLS.H, the UNPK
 * widenings, NARS/NARSU narrowing 2x32 to 2x16 and 4x16 to 4x8, SRARI.H and SRARCI.H at
 * exactly one half (positive and negative), ASX.H, SAX.H and their saturating forms at both
 * limits, HADD.H, HSUB.H, ABSD.H, ADDUS.B, SUBUS.B, MINU.B, MAXU.B, ABSDU.B and the packs
 * PACKHH.H, PACKHL.H, PACKLH.H, with lanes that differ, the flags each writes and predication
 * on a false flag. Expected values follow the specification's custom-1 table; the scoreboard
 * compares every result with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

/* a0 = op(a1 = va, a2 = vb); fails with code unless a0 = expect */
.macro op_rr f3, sub, va, vb, expect, code
  li a1, \va
  li a2, \vb
  od_simd \f3, \sub, 10, 11, 12
  check a0, \expect, \code
.endm
/* a0 = op(a1 = va, immediate rs2-field imm); fails with code unless a0 = expect */
.macro op_ri f3, sub, va, imm, expect, code
  li a1, \va
  od_simd \f3, \sub, 10, 11, \imm
  check a0, \expect, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPSTAT, zero
  /* ---- CLS.W (funct3 100 sub 4, rs2-field 0), CLS.H (rs2-field 1) */
  op_ri 4, 4, 0, 0, 31, 1
  op_ri 4, 4, 0xffffffff, 0, 31, 2
  op_ri 4, 4, 0x40000000, 0, 0, 3
  check_znv 1, 0, 0, 4
  op_ri 4, 4, 0x00010000, 0, 14, 5
  op_ri 4, 4, 0xffff8000, 0, 16, 6
  op_ri 4, 4, 0x0001ffff, 1, 0x000e000f, 7   /* lanes 0x0001: 14, 0xffff: 15 */
  op_ri 4, 4, 0x4000c000, 1, 0x00000001, 8   /* lanes 0x4000: 0, 0xc000: 1 */

  /* ---- UNPK (funct3 100 sub 5): bytes b3..b0 = 0x7f, 0x01, 0x80, 0xff */
  op_ri 4, 5, 0x7f0180ff, 0, 0xff80ffff, 10  /* UNPK.BL: {sext(b1), sext(b0)} */
  check_znv 0, 1, 0, 11
  op_ri 4, 5, 0x7f0180ff, 1, 0x007f0001, 12  /* UNPK.BH: {sext(b3), sext(b2)} */
  op_ri 4, 5, 0x7f0180ff, 2, 0x008000ff, 13  /* UNPKU.BL */
  op_ri 4, 5, 0x7f0180ff, 3, 0x007f0001, 14  /* UNPKU.BH */

  /* ---- NARS.WH (sub 6), NARSU.WH (sub 7): rd = {sat(rs2), sat(rs1)} */
  op_rr 4, 6, 0x00012345, 0xffff8000, 0x80007fff, 20  /* lane 0 clamps, -32768 fits */
  check_znv 0, 1, 1, 21
  op_rr 4, 6, 0x80000000, 0x7fffffff, 0x7fff8000, 22  /* both limits */
  op_rr 4, 6, 0x00001234, 0xfffffffe, 0xfffe1234, 23  /* no clamp */
  check_znv 0, 1, 0, 24
  op_rr 4, 7, -5, 0x00012345, 0xffff0000, 25          /* unsigned: 0 and 0xffff */
  check_znv 0, 1, 1, 26
  op_rr 4, 7, 0x0000ffff, 0, 0x0000ffff, 27
  check_znv 0, 0, 0, 28

  /* ---- SRARI.H (funct3 101 sub 4), SRARCI.H (sub 5), n = rs2-field */
  op_ri 5, 4, 0x0003fffd, 1, 0x0002ffff, 30  /* 1.5, -1.5: 2, -1 */
  op_ri 5, 5, 0x0003fffd, 1, 0x0002fffe, 31  /* 2, -2 */
  op_ri 5, 4, 0x0005fffb, 1, 0x0003fffe, 32  /* 2.5, -2.5: 3, -2 */
  op_ri 5, 5, 0x0005fffb, 1, 0x0002fffe, 33  /* 2, -2 */
  op_ri 5, 4, 0x00180008, 4, 0x00020001, 34  /* 24 >> 4 = 1.5, 8 >> 4 = 0.5 */
  op_ri 5, 5, 0x00180008, 4, 0x00020000, 35
  op_ri 5, 4, 0x7fff8000, 15, 0x0001ffff, 36 /* 1 - 2^-15 rounds to 1, -1 exact */
  check_znv 0, 0, 0, 37
  op_ri 5, 5, 0x7fff8000, 15, 0x0001ffff, 38
  op_ri 5, 4, 0x7fff8000, 0, 0x7fff8000, 39  /* n = 0: unchanged */

  /* ---- NARS.HB (sub 6), NARSU.HB (sub 7): {sat8(rs2.h1), sat8(rs2.h0), sat8(rs1.h1), ...} */
  op_rr 5, 6, 0x8000007f, 0x0080ff80, 0x7f80807f, 40
  check_znv 0, 0, 1, 41
  op_rr 5, 7, 0xffff0100, 0x00ff0001, 0xff0100ff, 42
  check_znv 0, 1, 1, 43
  op_rr 5, 7, 0x00010002, 0x00030004, 0x03040102, 44
  check_znv 0, 0, 0, 45
  op_rr 5, 6, 0x00010002, 0x00030004, 0x03040102, 46

  /* ---- ASX.H, SAX.H, ASXS.H, SAXS.H (funct3 110 sub 0..3); rs1 = {16, 32}, rs2 = {3, 5} */
  op_rr 6, 0, 0x00100020, 0x00030005, 0x0015001d, 50  /* {16 + 5, 32 - 3} */
  op_rr 6, 1, 0x00100020, 0x00030005, 0x000b0023, 51  /* {16 - 5, 32 + 3} */
  op_rr 6, 0, 0x7fff8000, 0x00010001, 0x80007fff, 52  /* wraps in both lanes */
  check_znv 0, 1, 0, 53
  op_rr 6, 2, 0x7fff8000, 0x00010001, 0x7fff8000, 54  /* ASXS: both lanes clamp */
  check_znv 0, 0, 1, 55
  op_rr 6, 1, 0x7fff8000, 0x00010001, 0x7ffe8001, 56  /* SAX inside the range */
  op_rr 6, 3, 0x7fff8000, 0x00010001, 0x7ffe8001, 57  /* SAXS: no clamp */
  check_znv 0, 0, 0, 58
  op_rr 6, 3, 0x80007fff, 0x00010001, 0x80007fff, 59  /* SAXS: both limits */
  check_znv 0, 1, 1, 60

  /* ---- HADD.H, HSUB.H, ABSD.H (funct3 110 sub 4..6) */
  op_rr 6, 4, 0x7fff8000, 0x7fff8000, 0x7fff8000, 61  /* 65534 >> 1, -65536 >> 1 */
  check_znv 0, 0, 0, 62
  op_rr 6, 4, 0x0003ffff, 0, 0x0001ffff, 63  /* -1 >> 1 = -1 (toward minus infinity) */
  op_rr 6, 5, 0x7fff8000, 0x80007fff, 0x7fff8000, 64  /* 65535 >> 1, -65535 >> 1 */
  op_rr 6, 6, 0x7fff8000, 0x80007fff, 0xffffffff, 65  /* |difference| 65535, unsigned */
  check_znv 0, 1, 0, 66
  op_rr 6, 6, 0x00050003, 0x00030005, 0x00020002, 67

  /* ---- unsigned bytes (funct3 111 sub 0..4) */
  op_rr 7, 0, 0xff801001, 0x01802002, 0xffff3003, 70  /* ADDUS.B: two lanes clamp */
  check_znv 0, 1, 1, 71
  op_rr 7, 1, 0x00803010, 0x01401020, 0x00402000, 72  /* SUBUS.B: two lanes clamp */
  check_znv 0, 0, 1, 73
  op_rr 7, 1, 0x11223344, 0x01020304, 0x10203040, 74  /* no clamp */
  check_znv 0, 0, 0, 75
  op_rr 7, 2, 0x80ff0102, 0x7f000201, 0x7f000101, 76  /* MINU.B (signed: 0x80ff0101) */
  op_rr 7, 3, 0x80ff0102, 0x7f000201, 0x80ff0202, 77  /* MAXU.B */
  op_rr 7, 4, 0x00ff1080, 0xff001090, 0xffff0010, 78  /* ABSDU.B */
  check_znv 0, 1, 0, 79
  op_rr 7, 4, 0x12345678, 0x12345678, 0, 80
  check_znv 1, 0, 0, 81

  /* ---- packs (funct3 111 sub 5..7) */
  op_rr 7, 5, 0x11112222, 0x33334444, 0x33331111, 90  /* PACKHH.H {rs2.h1, rs1.h1} */
  op_rr 7, 6, 0x11112222, 0x33334444, 0x44441111, 91  /* PACKHL.H {rs2.h0, rs1.h1} */
  op_rr 7, 7, 0x11112222, 0x33334444, 0x33332222, 92  /* PACKLH.H {rs2.h1, rs1.h0} */

  /* ---- predication: a false flag leaves rd and the flags unchanged; a predicate on V of
   * the destination */
  od_flop 5, 2, 0, 0         /* FCLR f2 */
  li a1, 0xff801001
  li a2, 0x01802002
  li a0, 0x00005555
  od_simd 7, 0, 13, 11, 11   /* ADDUS.B of rs1 with itself: 0xffff2002, N = 1, V = 1 */
  check_znv 0, 1, 1, 100, 13
  od_simd 7, 1, 10, 11, 12, 3    /* SUBUS.B under f2: off */
  od_simd 4, 6, 10, 11, 12, 3    /* NARS.WH under f2: off */
  od_simd 6, 3, 10, 11, 12, 3    /* SAXS.H under f2: off */
  od_simd 5, 4, 10, 11, 1, 3     /* SRARI.H under f2: off */
  od_simd 4, 4, 10, 11, 0, 3     /* CLS.W under f2: off */
  check a0, 0x00005555, 101
  check_znv 0, 0, 0, 102         /* a0: the flags of the LI */
  check_znv 0, 1, 1, 108, 13
  od_simd 7, 5, 13, 11, 12, 11   /* PACKHH.H a3 under V(a3): executes, V = 0 */
  check a3, 0x0180ff80, 103
  check_znv 0, 0, 0, 104, 13
  od_simd 4, 6, 13, 11, 12, 11   /* NARS.WH a3 under V(a3) (now 0): off */
  check a3, 0x0180ff80, 105
  od_simd 7, 0, 13, 11, 12, 14   /* ADDUS.B a3 under !V(a3): executes */
  check a3, 0xffff3003, 106
  csrr a0, OD_CSR_DSPSTAT
  check a0, 1, 107
  .option pop
  pass
