/* A 32-bit branch target in the last halfword of a fetch line (offset 3, straddling into the
 * next line): a predicted-taken branch to it costs at most one bubble and a mispredict to it
 * the fixed penalty, as at the other offsets (timing chapter; fe_target.h describes the
 * measurements, fe_target_align the offsets 0, 1, 2). */
#include "fe_target.h"

  .text
never_taken:
  fail 99
  target_loop_fn 3

TEST_BEGIN
  .option push
  .option norvc
  target_calibrate
  target_loop 3, 2
  li a6, 0
  target_miss 3, 2, 3
  check a6, 3 * N, 4
  .option pop
  pass
