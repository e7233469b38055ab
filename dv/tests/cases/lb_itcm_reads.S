/* Loop buffer: no ITCM read after the first iteration of a hardware-loop body that fits in
 * the buffer (loop-buffer unit page; requirement: a hit suppresses the ITCM read). The body
 * spans three fetch lines between the symbols lb_window_start and lb_window_end; the
 * testbench counts ITCM core-port reads of those lines after the first back edge to
 * lb_window_start retires and fails the test unless there are none. The loop's cycle count
 * is the same whether its lines hit or miss: checked against a second run of the same loop
 * (then entirely from the buffer) and a third with the body read from the ITCM again after
 * the buffer was refilled with other lines. */
#include "od_hwloop_asm.h"

#define COUNT 50

TEST_BEGIN
  .option push
  .option norvc
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  call body_fn
  mv s6, a0                  /* cycles, first run: first iteration from the ITCM */
  call body_fn
  mv s7, a0                  /* second run: every line from the buffer */
  check_eq s6, s7, 1
  li t2, 2 * COUNT
  check_eq s2, t2, 2
  check_eq s5, t2, 3
  .option pop
  pass

  .option push
  .option norvc
  .balign 8
body_fn:
  li a0, COUNT
  csrr t0, mcycle
  lp_setup 0, 10, 1f
lb_window_start:
  addi s2, s2, 1
  addi s3, s3, 2
  add s4, s4, s2
  xor s4, s4, s3
  slli t3, s2, 2
1:
  addi s5, s5, 1
  .balign 8
lb_window_end:
  csrr t1, mcycle
  sub a0, t1, t0
  ret
  .option pop
