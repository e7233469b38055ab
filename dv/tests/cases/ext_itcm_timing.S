/* Timing of data loads from the ITCM (timing chapter, "Accesses outside the DTCMs", rows
 * "load from the ITCM" and "load after a store outside the DTCMs"). Blocks (N copies each,
 * time_block):
 *   1 LW of an ITCM word, back to back: OD_SPEC_ITCM_B2B cycles each;
 *   2 SW of an ITCM word in bank 0, then LW of another word in bank 0;
 *   3 SB of that word (a read-merge-write: its write cycle takes the bank in the cycle after
 *     the drain, announced by the TCM's refusal flop), then the same LW: the load's request
 *     meets the refused bank once, OD_SPEC_ITCM_WAIT cycle more per block than block 2;
 *   4 SB of a word in bank 1, then the LW of bank 0: the bank is not refused, as block 2.
 * In blocks 2 to 4 the load waits while the store is in W and while the write queue holds it,
 * the same in each; only the refusal differs. The stored bytes are read back. */
#include "od_ext.h"

#define N 8

  .section .text
  .balign 16
itcm_words:
  .word 0x600df00d, 0       /* bank 0: the loaded word, the stored word */
  .word 0, 0                /* bank 1: the stored word of block 4 */

.macro body_itcm_load
  lw a1, 0(s2)
.endm

.macro body_sw_lw
  sw a3, 4(s2)
  lw a1, 0(s2)
.endm

.macro body_sb_lw
  sb a4, 5(s2)
  lw a1, 0(s2)
.endm

.macro body_sb_other_lw
  sb a4, 9(s2)
  lw a1, 0(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, itcm_words
  li a2, 0x600df00d
  li a3, 0x11223344
  li a4, 0x5a
  li a1, 0
  time_block s0, body_itcm_load, N
  check_eq a1, a2, 1
  check s0, OD_SPEC_ITCM_B2B * N, 2

  time_block s3, body_sw_lw, N
  check_eq a1, a2, 3
  lw t2, 4(s2)
  check_eq t2, a3, 4
  time_block s4, body_sb_lw, N
  lw t2, 4(s2)
  check t2, 0x11225a44, 5
  time_block s5, body_sb_other_lw, N
  lw t2, 8(s2)
  check t2, 0x00005a00, 6
  sub t2, s4, s3
  check t2, OD_SPEC_ITCM_WAIT * N, 7
  sub t2, s5, s3
  check t2, 0, 8
  .option pop
  pass
