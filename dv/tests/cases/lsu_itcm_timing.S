/* Timing: back-to-back loads from the ITCM cost 3 cycles each (timing chapter, "Accesses
 * outside the DTCMs": an ITCM load requests in E2, its data enters the W register in its first
 * W cycle and it retires in the next; E1 stalls from the load's E2 cycle until then, so the
 * next load is in E1 3 cycles after it). Block: one LW of an ITCM word; N blocks cost 3 * N
 * cycles. A word store to the ITCM is then read back. */
#include "od_timing.h"

#define N 8

  .section .text
  .balign 8
itcm_word:
  .word 0x600df00d, 0

.macro body_itcm_load
  lw a1, 0(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, itcm_word
  li a2, 0x600df00d
  li a3, 0x1234
  li a1, 0
  time_block s0, body_itcm_load, N
  check_eq a1, a2, 1
  check s0, 3 * N, 2
  sw a3, 4(s2)
  lw a1, 4(s2)
  check_eq a1, a3, 3
  .option pop
  pass
