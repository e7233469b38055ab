/* Single steps across loop ends and exits of two nested hardware loops (requirement corner
 * case: a single step across a loop end; debug-unit chapter, single step; hardware-loop
 * page), with od_dbg_check_sequence (+dbg_check=step_loops, od_dbg_check_step_loops). After
 * meeting point 1 the debugger steps one instruction at a time up to step_loops_end: the
 * outer loop (loop 1, 2 iterations) holds the inner loop's LP.SETUP and body (loop 0, 2
 * iterations) and its own last instruction right after the inner loop's last, so the steps
 * cross the inner back edge, the inner exit into the outer end, the outer back edge and the
 * outer exit. Each step must halt at the reference model's next pc; the counts are checked
 * after the resume (codes 1 to 3) and the model must see the step across a loop end
 * (+expect_corner=step_loop_end). */
#include "dbg_check.h"
#include "od_hwloop_asm.h"

#define X_T3 28
#define X_T4 29

  dbgc_go_word

TEST_BEGIN
  .option push
  .option norvc
  li s2, 0
  li s3, 0
  li s4, 0
  dbgc_sync 1
  li t3, 2
  lp_setup 1, X_T3, 2f
  li t4, 2
  lp_setup 0, X_T4, 1f
  addi s2, s2, 1
1:
  addi s3, s3, 1
2:
  addi s4, s4, 1
  .globl step_loops_end
step_loops_end:
  nop
  check s2, 4, 1
  check s3, 4, 2
  check s4, 2, 3
  .option pop
  pass
