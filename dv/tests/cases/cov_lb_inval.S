/* Loop-buffer invalidation of the line being filled (loop-buffer page: an AXI slave write
 * into the ITCM invalidates a matching line, also in the cycle that line is filled). A
 * hardware loop of 94 32-bit ADDIs, 47 ITCM lines, more than the loop buffer holds in either
 * configuration, so its lines are refilled in every iteration, runs COUNT times while the
 * testbench (od_axi_patch_sequence) writes one word of a line in the middle of the body
 * through the AXI slave port NWRITES times, each time with the word it already holds: the
 * slave's ITCM requests meet fills of that line (random delays of the AXI valids,
 * +axi_slv_valid=70, and an odd loop period of 47 lines let the writes fall at every phase
 * of the loop). The code never changes, so the sums are exact:
 * a1 = 93 COUNT (each of the first 93 ADDIs adds 1), a2 = COUNT (the last adds 1). */
#include "od_hwloop_asm.h"

#define COUNT 200
#define NWRITES 192
#define BODY 94

  .data
  .balign 8
axi_patch_table:
  .word NWRITES
  .rept NWRITES
  .word patch_word, patch_word
  .endr

  .text
TEST_BEGIN
  .option push
  .option norvc
  li a0, COUNT
  li a1, 0
  li a2, 0
  .balign 8
  nop
  lp_setup 0, 10, loop_last
axi_patch_at:
  .rept (BODY / 2)
  addi a1, a1, 1
  .endr
patch_word:
  .rept (BODY / 2 - 1)
  addi a1, a1, 1
  .endr
loop_last:
  addi a2, a2, 1
  check a1, (93 * COUNT), 1
  check a2, COUNT, 2
  csrr t0, 0x806
  check t0, 0, 3
  .option pop
  pass
