/* Timing: control transfers to a target at every halfword offset of its 64-bit fetch line,
 * 16-bit and 32-bit targets (timing table, control transfers).
 * Mispredict: each block is a taken branch executed once (BTB miss, predicted not taken)
 * whose target, the next block's branch, lies at halfword h of its line; a block costs its
 * issue cycle and the mispredict penalty: 1 + OD_SPEC_MISPREDICT cycles at every offset, for
 * 16-bit (C.BEQZ) and 32-bit (BEQ) targets.
 * Predicted taken: a loop over a chain of jumps, each to the next at halfword h, trained
 * before it is timed; the chain of two jumps against the chain of one, both for ITER and
 * 2 ITER iterations, leaves the cost of ITER jumps. A jump costs its issue cycle and at
 * most the predicted-taken penalty: OD_SPEC_TAKEN, or OD_SPEC_TAKEN_STRADDLE for a 32-bit
 * target in halfword 3 that is itself a predicted-taken jump (its BTB entry is held by the
 * next line at halfword 0, the case that keeps the two-line fetch).
 * Latency: a trained JAL to a 32-bit target that reads mcycle, at halfword 0, 1, 2 and 3:
 * the same count at every offset (the upper half of a halfword-3 target comes with its
 * line). */
#include "od_timing.h"

#define N 8
#define ITER 16

/* Padding to halfword h of the next line; never executed. */
.macro pad_to h
  .option push
  .option rvc
  .balign 8
  .rept \h
  c.nop
  .endr
  .option pop
.endm

.macro mis32 h
  beq zero, zero, .Lm\@
  pad_to \h
.Lm\@:
.endm

.macro mis16 h
  .option push
  .option rvc
  c.beqz a5, .Lm\@
  .option pop
  pad_to \h
.Lm\@:
.endm

.macro jmp32 h
  jal zero, .Lj\@
  pad_to \h
.Lj\@:
.endm

.macro jmp16 h
  .option push
  .option rvc
  c.j .Lj\@
  .option pop
  pad_to \h
.Lj\@:
.endm

/* One block per kind and offset, as time_block takes a macro without arguments. */
.macro mis32_0
  mis32 0
.endm
.macro mis32_1
  mis32 1
.endm
.macro mis32_2
  mis32 2
.endm
.macro mis32_3
  mis32 3
.endm
.macro mis16_0
  mis16 0
.endm
.macro mis16_1
  mis16 1
.endm
.macro mis16_2
  mis16 2
.endm
.macro mis16_3
  mis16 3
.endm

/* Latency of a predicted JAL to a 32-bit target at halfword h: the target reads mcycle. */
.macro lat_fn name, h
  .balign 8
\name:
  csrr t0, mcycle
  jal zero, 1f
  pad_to \h
1:
  csrr t1, mcycle
  sub a0, t1, t0
  ret
.endm

  .text
  lat_fn lat_0, 0
  lat_fn lat_1, 1
  lat_fn lat_2, 2
  lat_fn lat_3, 3

/* dst = cycles(2 ITER iterations) - cycles(ITER iterations) of a loop over k jumps of kind m
 * to halfword h. One copy of the loop runs four passes, with ITER and 2 ITER iterations in
 * turn (the count set without a branch); the first two train every branch on the way and
 * the last two are kept, so no BTB entry is allocated while they run. The loop starts at a
 * 32-byte boundary, so that its branches fall in the same BTB sets at every offset (the
 * sensor-hub BTB has four sets of two ways). */
.macro time_chain dst, m, h, k
  li s6, 0
.Lpass\@:
  andi t2, s6, 1
  li a1, ITER
  sll a1, a1, t2
  csrr t0, mcycle
  j .Lloop\@
  .balign 32
.Lloop\@:
  .rept \k
  \m \h
  .endr
  addi a1, a1, -1
  bnez a1, .Lloop\@
  csrr t1, mcycle
  sub t1, t1, t0
  andi t2, s6, 1
  sub t2, zero, t2
  xor s2, s2, t1
  and s2, s2, t2
  xor s2, s2, t1           /* s2: the count of ITER passes, kept over the 2 ITER pass */
  sub \dst, t1, s2
  addi s6, s6, 1
  li t2, 4
  blt s6, t2, .Lpass\@
.endm

/* Mispredict at halfword h: each block is its branch's issue cycle and the penalty. */
.macro check_mis m, h, code
  time_block a0, \m\()_\h, N
  check a0, (1 + OD_SPEC_MISPREDICT) * N, \code
.endm

/* Predicted taken at halfword h: the second jump of the chain, ITER times. */
.macro check_taken m, h, pen, code
  time_chain s3, \m, \h, 2
  time_chain s4, \m, \h, 1
  sub a0, s3, s4
  li t2, (1 + \pen) * ITER + 1
  blt a0, t2, .Ltaken_ok\@   /* at most the penalty per jump */
  fail \code
.Ltaken_ok\@:
.endm

/* Latency of lat_h in dst: three calls from one site, the last one kept (trained). */
.macro lat_run dst, h
  li s6, 3
.Llat\@:
  call lat_\h
  addi s6, s6, -1
  bnez s6, .Llat\@
  mv \dst, a0
.endm

.macro check_lat h, code
  lat_run a0, \h
  sub a0, a0, s5
  check a0, 0, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a5, 0
  check_mis mis32, 0, 10
  check_mis mis32, 1, 11
  check_mis mis32, 2, 12
  check_mis mis32, 3, 13
  check_mis mis16, 0, 14
  check_mis mis16, 1, 15
  check_mis mis16, 2, 16
  check_mis mis16, 3, 17
  check_taken jmp32, 0, OD_SPEC_TAKEN, 20
  check_taken jmp32, 1, OD_SPEC_TAKEN, 21
  check_taken jmp32, 2, OD_SPEC_TAKEN, 22
  check_taken jmp32, 3, OD_SPEC_TAKEN_STRADDLE, 23
  check_taken jmp16, 0, OD_SPEC_TAKEN, 24
  check_taken jmp16, 1, OD_SPEC_TAKEN, 25
  check_taken jmp16, 2, OD_SPEC_TAKEN, 26
  check_taken jmp16, 3, OD_SPEC_TAKEN, 27
  /* the same latency at every halfword offset: the halfword-3 target's upper half comes
   * with its line */
  lat_run s5, 0
  check_lat 1, 30
  check_lat 2, 31
  check_lat 3, 32
  .option pop
  pass
