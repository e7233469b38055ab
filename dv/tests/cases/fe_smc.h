/* fe_smc.h: the rewritten-code sites of fe_smc_axi (rewritten through the AXI slave port) and
 * fe_smc_store (rewritten by core stores), both followed by FENCE.I:
 *   A. a JAL predicted taken by the BTB (smc_jump), rewritten to an ADDI: the jumped-over
 *      instruction then runs;
 *   B. an instruction of a hardware-loop body held in the loop buffer under LB.LOCK
 *      (smc_loop), rewritten to another ADDI;
 *   C. the 32-bit target of a predicted-taken branch (smc_target), rewritten, the branch
 *      itself unchanged.
 * smc_table name: the table (count, then destination and source pairs) and the new words;
 * smc_sites: the three functions; smc_train: six runs of each with the old results;
 * smc_check: one run of each with the new results (codes 4..6). */
#ifndef FE_SMC_H
#define FE_SMC_H

#include "od_hwloop_asm.h"

.macro smc_table name
  .section .data
  .balign 8
  .option push
  .option norvc
\name:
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
.endm

.macro smc_sites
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
  .option pop
.endm

.macro smc_train
  li s2, 6
.Ltrain\@:
  call fn_jump
  check a0, 1, 1
  li a3, 20
  call fn_loop
  check a1, 20, 2
  li a4, 1
  call fn_target
  check a2, 1, 3
  addi s2, s2, -1
  bnez s2, .Ltrain\@
.endm

.macro smc_check
  call fn_jump
  check a0, 111, 4
  li a3, 20
  call fn_loop
  check a1, 60, 5
  li a4, 1
  call fn_target
  check a2, 7, 6
.endm

#endif
