/* Timing: hardware loops (timing chapter, "Hardware loops"): the back edge costs 0 cycles in
 * every iteration, the first included; LP.SETUP costs 3 cycles to the first body instruction;
 * the exit (fall-through after the last iteration) costs 0.
 * Body: two independent ALU instructions on one 8-byte aligned fetch line, which pair: one
 * issue cycle per iteration. Loop(n) = cycles of "LP.SETUP count n; body" between two mcycle
 * reads; Plain(n) = the same with LP.SETUP replaced by a NOP and the body unrolled n times.
 * Checked: Loop(2N) - Loop(N) = N (no back-edge cycle), and Loop(n) - Plain(n) = 3 for n = 1
 * and n = N (set-up 3, exit 0, and no cost from the back edges).
 * Nested loops sharing their last instruction: Nest(m) = m outer iterations, each a MV of the
 * inner count and the inner LP.SETUP (dependent: 2 issue cycles), the set-up (3) and K inner
 * iterations of one cycle; the shared last instruction exits the inner loop and takes the
 * outer back edge in one commit. Checked: Nest(m + 1) - Nest(m) = K + 5 for m = 2 and 3 (the
 * shared-end back edge costs 0). */
#include "od_hwloop_asm.h"
#include "od_timing.h"

#define N 16
#define K 8

/* Nest(m): dst = cycles of m outer iterations of K inner ones, sharing the last instruction */
.macro time_nest dst, m
  li a0, \m
  li a2, K
  .balign 8
  csrr t0, mcycle
  lp_setup 1, 10, .Lend\@
  mv a1, a2
  lp_setup 0, 11, .Lend\@
  addi s2, s2, 1
.Lend\@:
  addi s3, s3, 1
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* Loop(n): dst = cycles */
.macro time_loop dst, n
  li a0, \n
  .balign 8
  csrr t0, mcycle
  lp_setup 0, 10, .Llast\@
  addi s2, s2, 1
.Llast\@:
  addi s3, s3, 1
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* Plain(n): dst = cycles */
.macro time_plain dst, n
  .balign 8
  csrr t0, mcycle
  nop
  .rept \n
  addi s2, s2, 1
  addi s3, s3, 1
  .endr
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, 0
  li s3, 0
  time_loop s4, N
  time_loop s5, 2 * N
  sub a0, s5, s4
  check a0, N, 1             /* back edge: 0 cycles */
  time_loop s4, 1
  time_plain s5, 1
  sub a0, s4, s5
  check a0, OD_SPEC_LP_SETUP, 2             /* set-up 3, exit 0 */
  time_loop s4, N
  time_plain s5, N
  sub a0, s4, s5
  check a0, OD_SPEC_LP_SETUP, 3             /* set-up 3, N - 1 back edges and the exit: 0 */
  li t2, 5 * N + 2
  check_eq s2, t2, 4
  time_nest s4, 2
  time_nest s5, 3
  time_nest s6, 4
  sub a0, s5, s4
  check a0, K + 5, 5         /* shared-end back edge: 0 cycles */
  sub a0, s6, s5
  check a0, K + 5, 6
  .option pop
  pass
