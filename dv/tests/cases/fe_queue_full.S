/* A predicted-taken jump to a 32-bit target in halfword 3 of its line while the fetch queue
 * is full (timing chapter, control transfers: one bubble at most for every predicted-taken
 * branch at every alignment, whatever the queue holds; the queue-room check for the target
 * line and the whole next line is made from flops). Each iteration of a trained branch loop
 * starts with a DIV whose result the next instruction uses, so issue waits some 34 cycles
 * while fetch fills the queue with the lines behind it: P lines of paired 32-bit ADDIs, then
 * a JAL (trained in the BTB) to a 32-bit ADDI at halfword k of the next line, then the loop's
 * count step and branch: a 32-bit ADDI and BNE (tail 0), or a C.ADDI and C.BNEZ (tail 1).
 * At k = 0 the branch's last halfword is in the line after the target's line (tail 0) or in
 * the target's line (tail 1); at k = 3 it is one line further, and the target's line and the
 * next line come in one fetch cycle, so the branch is predicted in the same fetch cycle after
 * the jump at both k. For P = 2 to 6 the jump's line and its target's line are fetched as
 * the queue fills and drains. The instructions and the issue order are the same at k = 0 and
 * k = 3, so an iteration costs the same at both (codes 10 + P, tail 0; 20 + P, tail 1); a2
 * counts the targets' executions (code 30). Each loop runs twice untimed, then N and 2N
 * iterations are timed. */
#include "od_timing.h"

#define N 4

.macro qf_fn p, k, c
  .balign 32
qf_fn_\p\()_\k\()_\c:
  div t4, a5, a6
  add t5, t4, t4
  .rept \p
  addi a3, a3, 1
  addi a4, a4, 1
  .endr
  jal zero, .Lt\@
  .option push
  .option rvc
  .balign 8
  .rept \k
  c.nop
  .endr
  .option pop
.Lt\@:
  addi a2, a2, 1
  .if \c
  .option push
  .option rvc
  c.addi a1, -1
  c.bnez a1, qf_fn_\p\()_\k\()_\c
  .option pop
  .else
  addi a1, a1, -1
  bnez a1, qf_fn_\p\()_\k\()_\c
  .endif
  ret
.endm

/* dst = cycles of N iterations of qf_fn_p_k in steady state */
.macro qf_time dst, p, k, c
  li a1, N
  call qf_fn_\p\()_\k\()_\c
  li a1, N
  call qf_fn_\p\()_\k\()_\c
  .balign 8
  li a1, N
  csrr t0, mcycle
  call qf_fn_\p\()_\k\()_\c
  csrr t1, mcycle
  sub s2, t1, t0
  .balign 8
  li a1, 2 * N
  csrr t0, mcycle
  call qf_fn_\p\()_\k\()_\c
  csrr t1, mcycle
  sub \dst, t1, t0
  sub \dst, \dst, s2
.endm

.macro qf_case p, c
  qf_time s3, \p, 0, \c
  qf_time s4, \p, 3, \c
  check_eq s3, s4, 10 + 10 * \c + \p
.endm

  .text
  qf_fn 2, 0, 0
  qf_fn 2, 3, 0
  qf_fn 3, 0, 0
  qf_fn 3, 3, 0
  qf_fn 4, 0, 0
  qf_fn 4, 3, 0
  qf_fn 5, 0, 0
  qf_fn 5, 3, 0
  qf_fn 6, 0, 0
  qf_fn 6, 3, 0
  qf_fn 2, 0, 1
  qf_fn 2, 3, 1
  qf_fn 3, 0, 1
  qf_fn 3, 3, 1
  qf_fn 4, 0, 1
  qf_fn 4, 3, 1
  qf_fn 5, 0, 1
  qf_fn 5, 3, 1
  qf_fn 6, 0, 1
  qf_fn 6, 3, 1

TEST_BEGIN
  .option push
  .option norvc
  li a2, 0
  li a5, 1000000
  li a6, 7
  qf_case 2, 0
  qf_case 3, 0
  qf_case 4, 0
  qf_case 5, 0
  qf_case 6, 0
  qf_case 2, 1
  qf_case 3, 1
  qf_case 4, 1
  qf_case 5, 1
  qf_case 6, 1
  check a2, 2 * 5 * 2 * 5 * N, 30
  .option pop
  pass
