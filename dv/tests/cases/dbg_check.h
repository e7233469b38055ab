/* dbg_check.h: meeting points of the debug-unit check programs (dbg_*.S) with the testbench's
 * od_dbg_check_sequence, which runs when the test has +dbg_check=NAME.
 *
 * dbgc_sync n: the program waits in a loop of two 32-bit instructions at dbgc_wait_<n> until
 * the word dbgc_go holds n. The debugger halts the core in that loop, does its checks, writes
 * n into dbgc_go and resumes. Uses t0, t1, t2.
 */
#ifndef DBG_CHECK_H
#define DBG_CHECK_H

#include "od_test.h"

.macro dbgc_sync n
  .option push
  .option norvc
  la t2, dbgc_go
  li t1, \n
  .globl dbgc_wait_\n
dbgc_wait_\n:
  lw t0, 0(t2)
  bne t0, t1, dbgc_wait_\n
  .option pop
.endm

/* The word dbgc_go, in the X DTCM. */
.macro dbgc_go_word
  .pushsection .data
  .balign 8
  .globl dbgc_go
dbgc_go:
  .word 0
  .word 0
  .popsection
.endm

#endif
