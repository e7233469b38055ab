/* 32-bit branch targets at halfword offsets 0, 1 and 2 of a fetch line: a predicted-taken
 * branch costs at most one bubble and a mispredict its fixed penalty whatever the target's
 * alignment (timing chapter; fe_target.h describes the measurements). Offset 3 is
 * fe_target_last. */
#include "fe_target.h"

  .text
never_taken:
  fail 99
  target_loop_fn 0
  target_loop_fn 1
  target_loop_fn 2

TEST_BEGIN
  .option push
  .option norvc
  target_calibrate
  target_loop 0, 2
  target_loop 1, 3
  target_loop 2, 4
  li a6, 0
  target_miss 0, 2, 5
  target_miss 1, 2, 6
  target_miss 2, 3, 7
  check a6, 9 * N, 8
  .option pop
  pass
