/* MAC unit (custom-0), the ETSI-compatible Q15 forms (xop 5, funct3 001: LMAC.L, LMAC.H,
 * LMSU.L, LMSU.H, LMULT.L) from the DSP extension chapter, section "Extended custom-0
 * operations": L_mult(a, b) = sat_32(2 a b), then one add saturating on the exact sum; the
 * product clamp, the add clamp above and below, an accumulator outside the 32-bit range, V of
 * each and not sticky, the case where two L_mac differ from one MAC2S.HQ, a false predicate,
 * and the reserved encodings. Expected values are worked out in the comments; the scoreboard
 * compares every retired instruction with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"
#include "od_dsp_x_asm.h"

xtest_begin
  li s4, 0x80008000                /* (-1, -1) */
  li s5, 0x7fff8000                /* (1 - 2^-15, -1) */
  od_flop 5, 0, 0, 0               /* FCLR f0: predicate 1 is false */
  /* ---- xop 5 (funct3 001): L_mult(a, b) = sat_32(2 a b), then one saturating add */
  li s6, 0x40004000                /* 0.5, 0.5 */
  li s7, 0x20002000                /* 0.25, 0.25 */
  od_macx 1, 4, XOP_ETSI, 0, 22, 23       /* LMULT.L: 2 x 0x4000 x 0x2000 = 0x1000_0000 */
  xcheck_acc 0, 0x00, 0x10000000, 52
  check_znv 0, 0, 0, 54, 0, 1
  od_macx 1, 4, XOP_ETSI, 0, 20, 20       /* LMULT.L of (-1) x (-1) clamps: 0x7FFF_FFFF, V */
  xcheck_acc 0, 0x00, 0x7fffffff, 55
  check_znv 0, 0, 1, 57, 0, 1
  acc_clr 1
  od_macx 1, 1, XOP_ETSI, 1, 22, 22       /* LMAC.H: 0 + 2 x 0x4000 x 0x4000 = 0x2000_0000 */
  od_macx 1, 0, XOP_ETSI, 1, 22, 23       /* LMAC.L: + 0x1000_0000 = 0x3000_0000 */
  xcheck_acc 1, 0x00, 0x30000000, 58
  od_macx 1, 3, XOP_ETSI, 1, 22, 23       /* LMSU.H: - 0x1000_0000 = 0x2000_0000 */
  od_macx 1, 2, XOP_ETSI, 1, 22, 22       /* LMSU.L: - 0x2000_0000 = 0 (Z) */
  check_znv 1, 0, 0, 60, 1, 1
  /* the add clamp: a1 = 0x7FFF_0000, LMAC.L of (-1) x (-1): the product clamps to
   * 0x7FFF_FFFF, the sum clamps to 0x7FFF_FFFF, V */
  li t0, 0x7fff0000
  acc_wlo 1, 5
  od_macx 1, 0, XOP_ETSI, 1, 20, 20
  xcheck_acc 1, 0x00, 0x7fffffff, 61
  check_znv 0, 0, 1, 63, 1, 1
  /* LMSU.L below: a1 = -2^31, - 2 x 0x4000 x 0x4000 = -2^31 - 2^29 clamps to -2^31, V */
  li t0, 0x80000000
  acc_wlo 1, 5
  od_macx 1, 2, XOP_ETSI, 1, 22, 22
  xcheck_acc 1, 0xff, 0x80000000, 64
  check_znv 0, 1, 1, 66, 1, 1
  /* A outside the 32-bit range (2^32): LMAC.L of 0 gives sat_32(2^32) = 0x7FFF_FFFF, V */
  acc_clr 1
  li t0, 1
  acc_whi 1, 5
  od_macx 1, 0, XOP_ETSI, 1, 0, 0
  xcheck_acc 1, 0x00, 0x7fffffff, 67
  /* two L_mac against one MAC2S.HQ on rs1 = s4 (-1, -1), rs2 = s5 (-1, 1 - 2^-15):
   * MAC2S.HQ adds 2^31 + (-2^31 + 2^16) = 2^16 once: 0x0001_0000; LMAC.L adds L_mult(-1,
   * -1) = 2^31 - 1 (V), LMAC.H adds -2^31 + 2^16: 2^16 - 1 = 0x0000_FFFF with V = 0 (the
   * last write; DSPSTAT.SV keeps the clamp) */
  acc_clr 2
  od_mac 1, 3, 2, 20, 21
  xcheck_acc 2, 0x00, 0x00010000, 69
  acc_clr 3
  od_macx 1, 0, XOP_ETSI, 3, 20, 21
  check_znv 0, 0, 1, 71, 3, 1
  od_macx 1, 1, XOP_ETSI, 3, 20, 21
  xcheck_acc 3, 0x00, 0x0000ffff, 72
  check_znv 0, 0, 0, 74, 3, 1
  /* a false predicate (f0 clear): LMAC.L off */
  od_macx 1, 0, XOP_ETSI, 3, 22, 22, 1
  xcheck_acc 3, 0x00, 0x0000ffff, 75

  /* ---- reserved encodings (also predicated off) */
  illegal_xr 0x0B, 1, 5, (4 * XOP_ETSI), 18, 19, 0, 140  /* xop 5 sub 5 */
  illegal_xr 0x0B, 0, 0, (4 * XOP_ETSI), 18, 19, 0, 141  /* xop 5 with funct3 000 */
  illegal_xr 0x0B, 4, 0, (4 * XOP_ETSI), 18, 19, 1, 142  /* xop 5 with funct3 100 */
xtest_end
