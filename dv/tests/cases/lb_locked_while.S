/* Loop buffer locked by software for a while-loop (loop-buffer unit page: LB.LOCK turns on
 * lock-on-fill, LB.UNLOCK turns it off and unlocks every line). The while-loop is a branch
 * loop, not a hardware loop, so its lines enter the buffer only because of lock-on-fill; the
 * lock is taken right before the loop so that only the loop's lines are locked. The
 * testbench counts ITCM reads of the lines between lb_window_start and lb_window_end after the
 * first taken back branch and fails the test unless there are none. LBCTL reads LOCK = 1 and
 * LOCKED = 1 right after LB.LOCK (the reading instruction's own line, the only one executed
 * since: registers chapter, LBCTL) and 0 after LB.UNLOCK. */
#include "od_hwloop_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  csrr t0, 0x80C
  check t0, 0, 1
  li s2, 0
  li s3, 0
  li a0, 40
  call while_fn
  check s4, 0x00010001, 2
  csrr t0, 0x80C
  check t0, 0, 3
  check s2, 40, 4
  li t2, 820
  check_eq s3, t2, 5
  .option pop
  pass

  .option push
  .option norvc
  .balign 8
while_fn:
  lb_lock
  csrr s4, 0x80C
  .balign 8
lb_window_start:
  addi s2, s2, 1
  add s3, s3, s2
  addi a0, a0, -1
  bnez a0, lb_window_start
  .balign 8
lb_window_end:
  lb_unlock
  ret
  .option pop
