/* Code rewritten through the AXI slave port, then FENCE.I (fetch page: FENCE.I clears every
 * BTB entry and the align unit empties the loop buffer, locked lines included; loop-buffer
 * page: an AXI slave write to the ITCM invalidates a matching line). Three sites are first
 * run often enough to be predicted or buffered:
 *   A. a JAL predicted taken by the BTB (smc_jump), rewritten to an ADDI: the jumped-over
 *      instruction then runs;
 *   B. an instruction of a hardware-loop body held in the loop buffer under LB.LOCK
 *      (smc_loop), rewritten to another ADDI;
 *   C. the 32-bit target of a predicted-taken branch (smc_target), rewritten, the branch
 *      itself unchanged.
 * When the program reaches axi_patch_at the testbench (od_axi_patch_sequence) writes the
 * three words of axi_patch_table through the AXI slave port and into the reference model;
 * the program waits in a delay loop, executes FENCE.I, and runs each site again: the results
 * are those of the new code, so no stale prediction, loop-buffer line or fetched line changed
 * an instruction. Expected values follow from the instructions. */
#include "od_hwloop_asm.h"

#define DELAY 400

  .section .data
  .balign 8
  .option push
  .option norvc
axi_patch_table:
  .word 3
  .word smc_jump, new_jump
  .word smc_loop, new_loop
  .word smc_target, new_target
new_jump:
  addi a0, a0, 10
new_loop:
  addi a1, a1, 3
new_target:
  addi a2, a2, 7
  .option pop

  .text
  .option push
  .option norvc
  .balign 8
/* A: returns 1, after the rewrite 111 */
fn_jump:
  li a0, 0
smc_jump:
  j 1f
  addi a0, a0, 100
1:
  addi a0, a0, 1
  ret

/* B: a1 += 1 (after the rewrite 3) in each of a3 iterations, under LB.LOCK */
  .balign 8
fn_loop:
  lb_lock
  li a1, 0
  lp_setup 0, 13, 2f
  nop
smc_loop:
  addi a1, a1, 1
  nop
2:
  nop
  lb_unlock
  ret

/* C: a branch taken to smc_target when a4 != 0; returns a2 = 1 (after the rewrite 7) */
  .balign 8
fn_target:
  li a2, 0
  bnez a4, smc_target
  addi a2, a2, 50
  .balign 8
  nop
smc_target:
  addi a2, a2, 1
  ret

TEST_BEGIN
  li s2, 6
train:
  call fn_jump
  check a0, 1, 1
  li a3, 20
  call fn_loop
  check a1, 20, 2
  li a4, 1
  call fn_target
  check a2, 1, 3
  addi s2, s2, -1
  bnez s2, train
axi_patch_at:
  li s3, DELAY
3:
  addi s3, s3, -1
  bnez s3, 3b
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I */
  call fn_jump
  check a0, 111, 4
  li a3, 20
  call fn_loop
  check a1, 60, 5
  li a4, 1
  call fn_target
  check a2, 7, 6
  .option pop
  pass
