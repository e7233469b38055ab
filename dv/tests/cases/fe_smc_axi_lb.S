/* Code rewritten through the AXI slave port, the loop buffer's line without FENCE.I
 * (loop-buffer page: a write by the AXI slave into the ITCM invalidates a matching line,
 * locked or not), the BTB and fetch-queue sites with it (programmer's model: fetch sees a
 * rewritten instruction after a FENCE.I). The three sites of fe_smc.h are trained; when the
 * program reaches axi_patch_at the testbench (od_axi_patch_sequence) writes the three new
 * words through the AXI slave port. After the delay loop (the fetch queue then holds none of
 * the sites' lines) the hardware loop of site B, whose lines are locked in the buffer, runs
 * with no FENCE.I and must execute its new instruction: 20 iterations of a1 += 3 (code 5).
 * Then FENCE.I, and the predicted JAL of site A and the branch target of site C run with
 * their new instructions (codes 4, 6). Expected values follow from the instructions. */
#include "fe_smc.h"

#define DELAY 400

  smc_table axi_patch_table
  smc_sites

TEST_BEGIN
  .option push
  .option norvc
  smc_train
axi_patch_at:
  li s3, DELAY
3:
  addi s3, s3, -1
  bnez s3, 3b
  li a3, 20
  call fn_loop
  check a1, 60, 5
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I */
  call fn_jump
  check a0, 111, 4
  li a4, 1
  call fn_target
  check a2, 7, 6
  .option pop
  pass
