/* APB protection of the debug unit at the top level (debug-unit chapter, "Protection"), with
 * od_dbg_check_sequence (+dbg_check=pprot): while the core is halted at meeting point 1 and
 * while it runs the counting loop after it, the debugger makes non-secure and unprivileged
 * accesses to every register but DBG_ID, DBG_STATUS and DBG_COUNT (each refused with PSLVERR
 * without a wait state, changing nothing) and reads those three with every PPROT. The loop's
 * count is checked at the end: the refused halt requests did not stop it. */
#include "dbg_check.h"

#define LOOP_COUNT 30000

  dbgc_go_word

TEST_BEGIN
  li s2, 0
  dbgc_sync 1
  li s3, LOOP_COUNT
1:
  addi s2, s2, 1
  addi s3, s3, -1
  bnez s3, 1b
  dbgc_sync 2
  li t0, LOOP_COUNT
  check_eq s2, t0, 1
  pass
