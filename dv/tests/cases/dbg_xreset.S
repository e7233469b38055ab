/* Resets of one domain while debugger accesses are under way (debug-unit chapter, "Clock-domain
 * crossing and resets"; integration chapter, "Resets"), with od_dbg_check_sequence
 * (+dbg_check=xreset, od_dbg_check_xreset), which asks the testbench for resets of the debug or
 * the core domain alone at chosen times. The program waits at dbgc_wait_1; each time the
 * debugger writes 1 into dbgc_go it clears dbgc_go, passes xr_bp_b and waits again, until the
 * debugger has set xr_done. Every start of the program (the first and one after each core
 * reset) passes xr_bp_a; neither is executed while the program waits, and xr_never is never
 * executed. s7 is the debugger's register (the program does not use it); xr_word, in the Y
 * DTCM outside the program's image (a core reset's reload leaves it alone), is the debugger's
 * memory word. */
#include "dbg_check.h"

  dbgc_go_word

  .globl xr_word
  .set xr_word, 0x80200400

  .section .data
  .balign 8
  .globl xr_done
xr_done:
  .word 0
  .word 0

TEST_BEGIN
  .option push
  .option norvc
  .globl xr_bp_a
xr_bp_a:
  addi s6, s6, 1
xr_loop:
  dbgc_sync 1
  sw zero, 0(t2)
  .globl xr_bp_b
xr_bp_b:
  addi s6, s6, 1
  la t0, xr_done
  lw t0, 0(t0)
  beqz t0, xr_loop
  .option pop
  pass
  .globl xr_never
xr_never:
  nop
