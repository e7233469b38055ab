/* An interrupt during FDIV.S and FSQRT.S: a software-set edge source is raised 0 to 8
 * instructions before a divide and a square root, so that the entry lands before or while they
 * iterate in E1 (28 cycles each); an iterating operation is cancelled, the handler runs, and
 * the operation is replayed from scratch after MRET. The results must be exact
 * (10.0 / 4.0 = 2.5, sqrt(4.0) = 2.0), and each trial must have entered the handler once. */
#include "od_irq_test.h"

  irq_log_data 4

  .text
  irq_vectors vtab, 2

irq_exception:
  fail 99

irq_action:
  ret

/* One trial: raise source 1, wait nops instructions, then the FP operation op; check rd. */
.macro trial nops, code
  irq_log_reset
  irq_set 1
  .rept \nops
  nop
  .endr
  fdiv.s f3, f1, f2
  fsqrt.s f4, f2
  fmv.x.w t0, f3
  li t1, 0x40200000
  beq t0, t1, .Ldiv_ok\@
  fail \code
.Ldiv_ok\@:
  fmv.x.w t0, f4
  li t1, 0x40000000
  beq t0, t1, .Lsqrt_ok\@
  fail \code + 1
.Lsqrt_ok\@:
  check_log 0, (LOG_ENTER | 1), \code + 2
  check_log 1, (LOG_EXIT | 1), \code + 3
  check_log_len 2, \code + 4
.endm

TEST_BEGIN
  li t0, 0x41200000
  fmv.w.x f1, t0
  li t0, 0x40800000
  fmv.w.x f2, t0
  irq_on vtab
  irq_edge 1, 5
  trial 0, 10
  trial 1, 20
  trial 2, 30
  trial 3, 40
  trial 4, 50
  trial 6, 60
  trial 8, 70
  pass
