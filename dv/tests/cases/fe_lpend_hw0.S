/* A predicted-taken branch to the last instruction of an active hardware-loop body, a 32-bit
 * ADDI at halfword k = 0, 1, 2, 3 of its line; at k = 3 the loop end is at halfword 0 of the
 * next line (timing chapter, control transfers: one bubble at most for every predicted-taken
 * branch at every alignment, with a loop end anywhere; fetch page, "Alignment of a fetch
 * target"). The body: LP.SETUP's next instruction, a BEQ taken to the target, padding never
 * executed, and the target, whose loop end sends fetch back to the BEQ (a free back edge).
 * The body's line layout is the same at every k but for the target's halfword, and at k = 3
 * the whole next line comes with the target's line, so every k costs what k = 0 costs
 * (codes 10 + k), and k = 0 costs 3 cycles per iteration: the BEQ issues alone, one bubble
 * (OD_SPEC_TAKEN), the target issues (code 9). Each loop runs twice untimed (the BEQ trained
 * in the BTB and bimodal table), then N and 2N iterations are timed. The results: a2 counts
 * the target's executions (code 20 + k). */
#include "od_timing.h"
#include "od_hwloop_asm.h"

#define N 16
#define X_A1 11

.macro lpend_fn k
  .balign 32
lpend_fn_\k:
  lp_setup 0, X_A1, .Lt\@
  beq zero, zero, .Lt\@
  .option push
  .option rvc
  .balign 8
  .rept \k
  c.nop
  .endr
  .option pop
.Lt\@:
  addi a2, a2, 1
  ret
.endm

/* s0 = cycles of N iterations of lpend_fn_k in steady state; a2 checked */
.macro lpend_time k
  li a2, 0
  li a1, N
  call lpend_fn_\k
  li a1, N
  call lpend_fn_\k
  .balign 8
  li a1, N
  csrr t0, mcycle
  call lpend_fn_\k
  csrr t1, mcycle
  sub s2, t1, t0
  .balign 8
  li a1, 2 * N
  csrr t0, mcycle
  call lpend_fn_\k
  csrr t1, mcycle
  sub s0, t1, t0
  sub s0, s0, s2
  check a2, 5 * N, 20 + \k
.endm

  .text
  lpend_fn 0
  lpend_fn 1
  lpend_fn 2
  lpend_fn 3

TEST_BEGIN
  .option push
  .option norvc
  lpend_time 0
  mv s3, s0
  check s3, N * (2 + OD_SPEC_TAKEN), 9
  lpend_time 1
  check_eq s0, s3, 11
  lpend_time 2
  check_eq s0, s3, 12
  lpend_time 3
  check_eq s0, s3, 13
  .option pop
  pass
