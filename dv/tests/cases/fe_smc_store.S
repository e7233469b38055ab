/* Code rewritten by core stores into the ITCM, then FENCE.I (programmer's model: a store to the
 * ITCM is written when it retires and fetch sees it after a later FENCE.I, which empties the
 * fetch queue and clears the loop buffer and the BTB), at the three sites of fe_smc.h after
 * they were run often enough to be predicted or buffered. The program copies the new words
 * (patch_table: destination and source pairs) with LW and SW, executes FENCE.I and runs each
 * site again: the results are those of the new code, so no stale prediction, loop-buffer line
 * or fetched line changed an instruction. Expected values follow from the instructions. */
#include "fe_smc.h"

  smc_table patch_table
  smc_sites

TEST_BEGIN
  .option push
  .option norvc
  smc_train
  la t0, patch_table
  lw t1, 0(t0)
4:
  lw t2, 4(t0)
  lw t3, 8(t0)
  lw t3, 0(t3)
  sw t3, 0(t2)
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 4b
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I */
  smc_check
  .option pop
  pass
