/* fe_target.h: the branch-target alignment programs fe_target_align (targets at halfword
 * offsets 0, 1, 2 of a fetch line) and fe_target_last (offset 3: the 32-bit target straddles
 * two lines). For a 32-bit target instruction at halfword offset k:
 *   target_loop k, code: a loop whose target is a 32-bit ADDI at offset k, followed by ten
 *     independent C.ADDI and a C.BNEZ back (loop_body), trained, then run for N and 2N
 *     iterations: the cost of N iterations exceeds the unrolled calibration (the same twelve
 *     instructions with a never-taken C.BEQZ, six cycles) by at most N, one bubble per
 *     predicted-taken branch (timing table: "predicted-taken branch or jump, BTB hit: at most
 *     1");
 *   target_miss k, issue, code: blocks of a taken BEQ that misses the BTB, to a 32-bit ADDI
 *     at offset k of the next line, then a C.J (also a BTB miss, never straddling, never to
 *     its fall-through) to the next block on an 8-byte boundary: two mispredicts per block at
 *     the fixed penalty of the timing table whatever the target's alignment (the target is in
 *     D 3 cycles after the redirect), and issue cycles: the BEQ, then the ADDI paired with the
 *     C.J when the C.J is in the line where the ADDI ends (offsets 0, 1 and 3: 2 cycles), or
 *     the C.J one cycle later from the next line (offset 2: 3 cycles; one line per cycle).
 * The expected figures come from the timing chapter (od_timing_spec.h). */
#ifndef FE_TARGET_H
#define FE_TARGET_H

#include "od_timing.h"

#define N 8

/* The loop body: the 32-bit ADDI at the target, ten independent C.ADDI (fetch runs ahead of
 * issue, four compressed instructions a line, so the fetch queue can hide a fetch bubble) and
 * the branch: twelve instructions, six issue cycles. */
.macro loop_body
  .option push
  .option rvc
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a7, 1
  c.addi t3, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  .option pop
.endm

.macro body_unrolled
  addi a1, a1, -1
  loop_body
  .option push
  .option rvc
  c.beqz a1, never_taken
  .option pop
.endm

.macro body_miss k
  .balign 8
  beq zero, zero, .Ltgt\@
  .option push
  .option rvc
  .rept 2 + \k
  c.nop
  .endr
.Ltgt\@:
  .option norvc
  addi a6, a6, 1
  .option rvc
  c.j .Lnext\@
  c.nop                        /* the C.J's fall-through is never its target */
  .option pop
  .balign 8
.Lnext\@:
.endm

/* The calibration into s1 (six cycles per unrolled body), checked with code 1. */
.macro target_calibrate
  li a1, 1000
  time_block s1, body_unrolled, N
  check s1, 6 * N, 1
.endm

/* the loop function loop_fn_k, its target at halfword offset k */
.macro target_loop_fn k
  .balign 8
  .option push
  .option rvc
  .rept \k
  c.nop
  .endr
  .option pop
loop_fn_\k:
  addi a1, a1, -1
  loop_body
  .option push
  .option rvc
  c.bnez a1, loop_fn_\k
  .option pop
  ret
.endm

/* Fails with code unless N iterations of loop_fn_k cost at most N cycles more than the
 * unrolled calibration in s1. */
.macro target_loop k, code
  li a1, N
  call loop_fn_\k
  li a1, N
  call loop_fn_\k
  .balign 8
  li a1, N
  csrr t0, mcycle
  call loop_fn_\k
  csrr t1, mcycle
  sub s2, t1, t0
  .balign 8
  li a1, 2 * N
  csrr t0, mcycle
  call loop_fn_\k
  csrr t1, mcycle
  sub s0, t1, t0
  sub s0, s0, s2
  sub a0, s0, s1
  li t2, N + 1
  blt a0, t2, .Lok\@
  fail \code
.Lok\@:
.endm

.macro body_miss_0
  body_miss 0
.endm
.macro body_miss_1
  body_miss 1
.endm
.macro body_miss_2
  body_miss 2
.endm
.macro body_miss_3
  body_miss 3
.endm

/* Fails with code unless N blocks with the target at offset k cost
 * N * (issue + 2 * penalty). */
.macro target_miss k, issue, code
  time_block s3, body_miss_\k, N
  check s3, N * ((\issue) + 2 * OD_SPEC_MISPREDICT), \code
.endm

#endif
