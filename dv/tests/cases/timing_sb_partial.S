/* Timing and data: a load partially covered by the store buffer takes its bytes from the
 * youngest older entries and the rest from the DTCM in E2, with the cycles of any DTCM load
 * (timing chapter, "Data hazards and interlocks", row "load partially covered by the store
 * buffer": no replay and no stall of its own; a pair SB, LW of the covered word takes the
 * cycles of a pair SB, LW of another word of the same bank, both paying the sub-word drain's
 * refused cycle of the row "sub-word store drain").
 *   calibration: SW of a word, then LW of that word (full coverage): 2 cycles per block;
 *   SB to one byte of a word, then LW of the word: as SB to the other word of its row, then LW;
 *   SH to the upper half of a word, then LW of the word: as SH to the other word, then LW;
 *   SB to byte 1, then LH of bytes 0..1: as SB to the other word, then LH;
 *   SW of a word, then LH of its upper half (full coverage): 2.
 * The reference model checks every loaded value; the program checks the last ones. */
#include "od_timing.h"

#define N 8

  .data
  .balign 8
buf:
  .word 0x11223344, 0x55667788

  .text
.macro body_sw_lw
  sw a2, 0(s2)
  lw a3, 0(s2)
.endm

.macro body_sb_lw
  sb a4, 1(s2)
  lw a3, 0(s2)
.endm

.macro body_sh_lw
  sh a5, 2(s2)
  lw a3, 0(s2)
.endm

.macro body_sb_lh
  sb a4, 1(s2)
  lh a3, 0(s2)
.endm

.macro body_sb_other_lw
  sb a4, 5(s2)
  lw a3, 0(s2)
.endm

.macro body_sh_other_lw
  sh a5, 6(s2)
  lw a3, 0(s2)
.endm

.macro body_sb_other_lh
  sb a4, 5(s2)
  lh a3, 0(s2)
.endm

.macro body_sw_lh
  sw a2, 0(s2)
  lh a3, 2(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, buf
  li a2, 0x0badf00d
  li a4, 0xa5
  li a5, 0x7e81
  time_block s0, body_sw_lw, N
  check s0, 2 * N, 1
  check a3, 0x0badf00d, 2
  time_block s1, body_sb_lw, N
  check a3, 0x0bada50d, 3
  time_block s3, body_sh_lw, N
  check a3, 0x7e81a50d, 4
  time_block s4, body_sb_lh, N
  check a3, 0xffffa50d, 5
  time_block s5, body_sw_lh, N
  check a3, 0x00000bad, 6
  check s5, 2 * N, 7
  time_block s6, body_sb_other_lw, N
  check_eq s1, s6, 8
  time_block s7, body_sh_other_lw, N
  check_eq s3, s7, 9
  time_block s8, body_sb_other_lh, N
  check_eq s4, s8, 10
  .option pop
  pass
