/* DBG_CTRL.HALT_ON_RESET at the top level (debug-unit chapter, DBG_CTRL [4] and the
 * HALT_ON_RESET row of the core-side integration; timing chapter), with od_dbg_check_sequence
 * (+dbg_check=reset), which asks the testbench for resets of the core alone (the debug reset
 * stays released; the program is reloaded and the reference model restarted). Every run of the
 * program meets the debugger at points 1 and 2, with s5 the value rs_loaded returned:
 *   run 1: HALT_ON_RESET is set at point 1 and the core runs on; core reset at point 2;
 *   the core halts before its first instruction (cause reset, DBG_DPC the boot address,
 *   nothing retired, minstret 0), also after the debugger has waited; run 2 likewise, then a
 *   core reset with fetch_enable_i low: the core halts out of reset the same way; the debugger
 *   writes rs_code over rs_loaded through DBG_ACMD space 3, reads it back, clears
 *   HALT_ON_RESET and resumes, which starts fetch; run 3 returns the loaded code's 0x600D;
 *   a core reset with HALT_ON_RESET clear: the core runs at once; run 4 returns the reloaded
 *   program's 1, the debugger writes that into rs_want and the program passes. */
#include "dbg_check.h"

  dbgc_go_word

  .section .data
  .balign 8
  .globl rs_want
rs_want:
  .word 0xFFFFFFFF
  .word 0
  .globl rs_code
rs_code:                      /* loaded over rs_loaded by the debugger */
  .option push
  .option norvc
  li a0, 0x600D
  ret
  nop
  .option pop

  .text
  .balign 8
  .globl rs_loaded
rs_loaded:
  .option push
  .option norvc
  li a0, 1
  ret
  nop
  nop
  .option pop

TEST_BEGIN
  li s5, 0
  dbgc_sync 1
  call rs_loaded
  mv s5, a0
  dbgc_sync 2
  la t0, rs_want
  lw t0, 0(t0)
  check_eq s5, t0, 1
  pass
