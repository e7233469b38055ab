/* fe_tight.h: a trained loop closed by a predicted-taken branch whose target is a 32-bit
 * instruction at halfword k = 0, 1, 2, 3 of its fetch line, for fe_target_exact (k = 0, 1, 2)
 * and fe_target_hw3 (k = 3). Timing chapter, control transfers; fetch page, "Alignment of a
 * fetch target".
 * The loop: the 32-bit ADDI at the target, five independent 32-bit ADDIs and a C.BNEZ back,
 * 13 halfwords ending at halfword 12 + k: issue takes 4 cycles per iteration (three pairs,
 * then the branch alone from slot 0). The front end supplies one line per cycle and loses one
 * fetch cycle per predicted-taken branch (OD_SPEC_TAKEN), which the fetch queue hides when
 * issue is slower; a target in halfword 3 of an ITCM line comes with the whole next line in
 * its fetch cycle. The lines of one iteration are 4 at k = 0, 1, 2 and 4 at k = 3, of which
 * the first two come in one cycle: 3 fetch cycles. One iteration therefore costs
 * max(ISSUE, fetch cycles + OD_SPEC_TAKEN): 5 cycles at k = 0, 1, 2 and 4 at k = 3.
 * The loop's lines do not enter the loop buffer (no hardware loop, no lock-on-fill), so every
 * line is read from the ITCM in every iteration. Each loop function runs twice untimed
 * (training the BTB and the bimodal counter), then N and 2N iterations are timed; the
 * difference is the cost of N iterations in steady state. */
#ifndef FE_TIGHT_H
#define FE_TIGHT_H

#include "od_timing.h"

#define N 16
#define ISSUE 4

/* tight_fn_k: target at halfword k of a line; a1 iterations */
.macro tight_fn k
  .balign 32
  .option push
  .option rvc
  .rept \k
  c.nop
  .endr
  .option pop
tight_fn_\k:
  addi a1, a1, -1
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a7, a7, 1
  .option push
  .option rvc
  c.bnez a1, tight_fn_\k
  .option pop
  ret
.endm

/* Fails with code unless N iterations of tight_fn_k cost exactly N * per cycles. */
.macro tight_loop k, per, code
  li a1, N
  call tight_fn_\k
  li a1, N
  call tight_fn_\k
  .balign 8
  li a1, N
  csrr t0, mcycle
  call tight_fn_\k
  csrr t1, mcycle
  sub s2, t1, t0
  .balign 8
  li a1, 2 * N
  csrr t0, mcycle
  call tight_fn_\k
  csrr t1, mcycle
  sub s0, t1, t0
  sub a0, s0, s2
  check a0, N * (\per), \code
.endm

#endif
