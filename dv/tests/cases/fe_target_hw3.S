/* Exact cost of a trained loop closed by a predicted-taken branch whose 32-bit target is in
 * halfword 3 of its fetch line (fe_tight.h): the whole next line comes with the target's
 * line and is not fetched again, so an iteration takes the issue time, ISSUE = 4 cycles
 * (code 13); a front end that fetches the next line one cycle after the target's line, or
 * fetches it a second time for the loop buffer, costs 5 or more. tests.list runs it also
 * under FIXED AXI slave bursts into the ITCM's free half aimed at either bank. */
#include "fe_tight.h"

  .text
  tight_fn 3

TEST_BEGIN
  .option push
  .option norvc
  tight_loop 3, ISSUE, 13
  .option pop
  pass
