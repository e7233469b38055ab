/* Loop-buffer invalidation of the line being filled (loop-buffer page: an AXI slave write
 * into the ITCM invalidates a matching line; a fill and an invalidation of one line in the
 * same cycle). A hardware loop of four 32-bit ADDIs in two ITCM lines runs COUNT times from
 * the loop buffer while the testbench (od_axi_patch_sequence) writes the first word of the
 * loop's first line through the AXI slave port NWRITES times, each time with the word it
 * already holds: every write invalidates that line, the next iteration misses and refills
 * it, and a later write meets a refill. The code never changes, so the sums are exact:
 * a1 = 3 COUNT, a2 = COUNT (each iteration adds 1 + 2 to a1 and 1 to a2). */
#include "od_hwloop_asm.h"

#define COUNT 3000
#define NWRITES 64

  .data
  .balign 8
axi_patch_table:
  .word NWRITES
  .rept NWRITES
  .word axi_patch_at, axi_patch_at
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
  addi a1, a1, 1
  addi a2, a2, 1
  addi a1, a1, 2
loop_last:
  addi a3, a3, 0
  check a1, (3 * COUNT), 1
  check a2, COUNT, 2
  csrr t0, 0x806
  check t0, 0, 3
  .option pop
  pass
