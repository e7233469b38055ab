/* Taken branches and hardware-loop ends that straddle two fetch lines (timing chapter: a
 * 32-bit branch that straddles two lines is predicted like any other, at most one bubble; a
 * 32-bit last instruction of a loop body straddling two lines costs 0 per back edge once its
 * length is recorded). Each straddling body is compared with a body of the same instructions
 * from the same 8-byte boundary whose control point does not straddle:
 *   loop end: S = ten C.ADDI, a C.ADDI and a 32-bit ADDI at halfword 3 of the third line, the
 *     straddling last instruction; R = the same with the ADDI before the C.ADDI, which is
 *     then the last instruction. Both take six issue cycles per iteration and free back
 *     edges, so 2N - N iterations cost the same (the LP.SETUP, the first back edge and the
 *     counter reads cancel);
 *   branch: S = ten C.ADDI, the C.ADDI of the count and a 32-bit BNEZ at halfword 3 of the
 *     third line; R = the same with a C.BNEZ, which does not straddle. N iterations of S cost
 *     at most N cycles more than N iterations of R (both at most one bubble per taken
 *     branch).
 * Every loop runs once before it is measured (BTB, return stack and loop-length record
 * trained). Results of all loops are checked. */
#include "od_timing.h"
#include "od_hwloop_asm.h"

#define N 8

/* ten independent C.ADDI: halfwords 0..9 from an 8-byte boundary */
.macro fillers
  .option push
  .option rvc
  .rept 3
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  .endr
  c.addi a2, 1
  .option pop
.endm

.macro c_insn insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
.endm

  .text
  .balign 8
branch_s:
  fillers
  c_insn c.addi a1, -1
  bnez a1, branch_s            /* halfword 3 of the third line: straddles */
  ret

  .balign 8
branch_r:
  fillers
  c_insn c.addi a1, -1
  c_insn c.bnez a1, branch_r   /* halfword 3 of the third line, 16-bit */
  ret

/* a0 iterations of a hardware-loop body whose last instruction straddles (loop_s) or not */
  .balign 8
  nop
loop_s:
  lp_setup 0, 10, 1f           /* at 4 mod 8: the body starts on an 8-byte boundary */
  fillers
  c_insn c.addi a3, 1
1:
  addi a5, a5, 1               /* halfword 3 of the third line: straddles */
  ret

  .balign 8
  nop
loop_r:
  lp_setup 0, 10, 2f
  fillers
  addi a5, a5, 1
2:
  c_insn c.addi a3, 1          /* halfword 0 of the fourth line */
  ret

/* dst = cycles of a call of fn with count reg = n */
.macro time_call dst, fn, reg, n
  .balign 8
  li \reg, \n
  csrr t0, mcycle
  call \fn
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* dst = cycles of 2N iterations minus cycles of N iterations of fn, trained first */
.macro time_iters dst, fn, reg
  li \reg, N
  call \fn
  time_call s2, \fn, \reg, N
  time_call \dst, \fn, \reg, 2 * N
  sub \dst, \dst, s2
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  time_iters s3, loop_s, a0
  time_iters s4, loop_r, a0
  check a5, 8 * N, 1
  check_eq s3, s4, 2
  time_iters s5, branch_s, a1
  time_iters s6, branch_r, a1
  check a1, 0, 3
  sub a0, s5, s6
  li t2, N + 1
  blt a0, t2, 3f
  fail 4
3:
  li t2, 48 * N
  check_eq a4, t2, 5
  .option pop
  pass
