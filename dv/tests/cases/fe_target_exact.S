/* Exact cost of a trained loop closed by a predicted-taken branch whose 32-bit target is at
 * halfword 0, 1 or 2 of its fetch line (fe_tight.h: 4 + OD_SPEC_TAKEN cycles per iteration,
 * codes 10 + k). tests.list runs it also under FIXED AXI slave bursts into the ITCM's free
 * half aimed at either bank, where the figures do not change. */
#include "fe_tight.h"

  .text
  tight_fn 0
  tight_fn 1
  tight_fn 2

TEST_BEGIN
  .option push
  .option norvc
  tight_loop 0, ISSUE + OD_SPEC_TAKEN, 10
  tight_loop 1, ISSUE + OD_SPEC_TAKEN, 11
  tight_loop 2, ISSUE + OD_SPEC_TAKEN, 12
  .option pop
  pass
