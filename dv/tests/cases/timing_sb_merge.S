/* Timing and data of a load partly covered by the store buffer (timing chapter, "Data hazards
 * and interlocks", row "load partially covered by the store buffer": no replay and no stall
 * of its own, the cycles of a load the buffer covers fully or not at all; each byte from the
 * youngest older entry that writes it, else from the DTCM; a misaligned load takes the rule
 * for each of its two words).
 * Each case runs N and 2N copies of a block of stores and one load (time_block) twice: the
 * load partly covered by the block's stores, and the same stores with the load moved to a
 * word of the same bank (address bit 3) that no store writes. The two counts must be equal:
 * the drains (read-merge-write refusals of the sub-word stores) are the same in both, so any
 * cycle the partial cover costs shows as a difference. Cases, in the X and the Y DTCM:
 *   1 SB byte 0, LW;          2 SB byte 3, LW;            3 SH bytes 2..3, LW;
 *   4 SB byte 1, LH bytes 0..1;                           5 SB byte 0, SB byte 2, LW (two
 *   entries);                 6 SH bytes 0..1, SB byte 1, LW (the younger entry wins byte 1);
 *   7 SB byte 1, LHU bytes 1..2 (misaligned in its word);
 *   8 SB byte 4, LW bytes 2..5 (runs into the next word of its row, that word partly
 *   covered, the first word not covered);
 *   9 SB byte 8, LW bytes 6..9 (runs into the next row);
 *  10 SB byte 1, LW, ADD of the load at d = 1 (the row "load": one stall, as for the
 *     reference load).
 * The row's count is asserted exactly as a difference of 0 cycles over N copies; the
 * absolute count of a block is not: the sub-word drains (a refused cycle each) and the full
 * store buffer set it, for the partial and the reference load alike. The reference model
 * compares every loaded value (scoreboard); the program checks the last value of each case,
 * worked out below from the buffer's initial bytes (little endian) and the stores before
 * it. */
#include "od_timing.h"

#define N 4   /* the blocks of both DTCMs fit the sensor-hub ITCM */

  .data
  .balign 8
xbuf:
  .word 0x11223344, 0x55667788, 0x0f1e2d3c, 0x4b5a6978
  .word 0x99aabbcc, 0xddeeff00, 0x8796a5b4, 0xc3d2e1f0

  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x11223344, 0x55667788, 0x0f1e2d3c, 0x4b5a6978
  .word 0x99aabbcc, 0xddeeff00, 0x8796a5b4, 0xc3d2e1f0

  .text
/* one store of rs and a load: sop rs, st(s2); lop a3, l(s2) */
.macro b1 sop, rs, st, lop, l
  \sop \rs, \st(s2)
  \lop a3, \l(s2)
.endm
.macro b_sh_lw st, l
  sh a5, \st(s2)
  lw a3, \l(s2)
.endm
.macro b_sb_sb_lw l
  sb a6, 0(s2)
  sb a6, 2(s2)
  lw a3, \l(s2)
.endm
.macro b_sh_sb_lw l
  sh a5, 0(s2)
  sb a4, 1(s2)
  lw a3, \l(s2)
.endm
.macro b_use l, src
  sb a4, 1(s2)
  lw a3, \l(s2)
  add a7, \src, a7
.endm

/* runs the partly covered block p and its reference block r; fails with code unless both
 * take the same cycles, with code + 1 unless the last loaded value is val */
.macro same_cycles p, r, val, code
  time_block s0, "\p", N
  check a3, \val, (\code + 1)
  time_block s1, "\r", N
  check_eq s0, s1, \code
.endm

/* every case on the buffer at s2; codes from base */
.macro cases base
  li a4, 0xa5
  li a5, 0x7e81
  li a6, 0x3c
  /* bytes 0..7 [44 33 22 11][88 77 66 55], 8..15 [3c 2d 1e 0f][78 69 5a 4b],
   * 16..23 [cc bb aa 99][00 ff ee dd], 24..31 [b4 a5 96 87][f0 e1 d2 c3] */
  /* [a5 33 22 11], [a5 33 22 a5], [a5 33 81 7e] */
  same_cycles "b1 sb, a4, 0, lw, 0", "b1 sb, a4, 0, lw, 16", 0x112233a5, (\base + 1)
  same_cycles "b1 sb, a4, 3, lw, 0", "b1 sb, a4, 3, lw, 16", 0xa52233a5, (\base + 3)
  same_cycles "b_sh_lw 2, 0", "b_sh_lw 2, 16", 0x7e8133a5, (\base + 5)
  /* [a5 a5 81 7e]: LH of bytes 0..1 = 0xa5a5, sign-extended */
  same_cycles "b1 sb, a4, 1, lh, 0", "b1 sb, a4, 1, lh, 16", 0xffffa5a5, (\base + 7)
  /* [3c a5 3c 7e] */
  same_cycles "b_sb_sb_lw 0", "b_sb_sb_lw 16", 0x7e3ca53c, (\base + 9)
  /* SH writes [81 7e], the younger SB byte 1: [81 a5 3c 7e] */
  same_cycles "b_sh_sb_lw 0", "b_sh_sb_lw 16", 0x7e3ca581, (\base + 11)
  /* byte 1 = 3c (a6; a4 would leave byte 1 as it is): [81 3c 3c 7e], LHU of bytes 1..2 */
  same_cycles "b1 sb, a6, 1, lhu, 1", "b1 sb, a6, 1, lhu, 17", 0x00003c3c, (\base + 13)
  /* byte 4 = a5: bytes 4..7 [a5 77 66 55]; LW of bytes 2..5 = [3c 7e a5 77] */
  same_cycles "b1 sb, a4, 4, lw, 2", "b1 sb, a4, 4, lw, 18", 0x77a57e3c, (\base + 15)
  /* byte 8 = a5: bytes 8..11 [a5 2d 1e 0f]; LW of bytes 6..9 = [66 55 a5 2d] */
  same_cycles "b1 sb, a4, 8, lw, 6", "b1 sb, a4, 8, lw, 22", 0x2da55566, (\base + 17)
  /* byte 1 = a5 again: [81 a5 3c 7e]; the ADD uses the load at d = 1 */
  same_cycles "b_use 0, a3", "b_use 16, a3", 0x7e3ca581, (\base + 19)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, xbuf
  cases 0
  la s2, ybuf
  cases 30
  .option pop
  pass
