/* Code rewritten through the AXI slave port, then FENCE.I (fetch page: FENCE.I clears every
 * BTB entry and the align unit empties the loop buffer, locked lines included; loop-buffer
 * page: an AXI slave write to the ITCM invalidates a matching line), at the three sites of
 * fe_smc.h after they were run often enough to be predicted or buffered. When the program
 * reaches axi_patch_at the testbench (od_axi_patch_sequence) writes the three words of
 * axi_patch_table through the AXI slave port and into the reference model; the program waits
 * in a delay loop, executes FENCE.I, and runs each site again: the results are those of the
 * new code, so no stale prediction, loop-buffer line or fetched line changed an instruction.
 * Expected values follow from the instructions. */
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
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I */
  smc_check
  .option pop
  pass
