/* Debugger TCM accesses under AXI slave traffic into the same banks (debug-unit chapter,
 * memory-access router: the round-robin arbiter of each TCM slave port lets the debugger wait
 * for at most one AXI beat; "Timing": a DBG_ACMD memory access takes 5 to 8 debug cycles plus
 * the core's grant and response), with od_dbg_check_sequence (+dbg_check=tcm) and
 * +axi_traffic=both,+axi_traffic_bank=0 (FIXED bursts back to back into bank 0 of both DTCMs).
 * While the program waits at meeting point 1 the debugger writes and reads back words of bank 0
 * of the X and the Y DTCM (tcm_x, tcm_y), each access timed, and checks that the traffic went
 * on meanwhile; after the resume the program checks the last words written. */
#include "dbg_check.h"

  dbgc_go_word

  .section .data
  .balign 16
  .globl tcm_x
tcm_x:                        /* bank 0: address bit 3 clear */
  .word 0x0000C0DE
  .word 0
  .section .ydata, "aw"
  .balign 16
  .globl tcm_y
tcm_y:
  .word 0x0000BEEF
  .word 0

TEST_BEGIN
  dbgc_sync 1
  la t0, tcm_x
  lw t1, 0(t0)
  li t2, 0xD0000000 + 15
  check_eq t1, t2, 1
  lw t1, 4(t0)
  li t2, 0xD1000000 + 15
  check_eq t1, t2, 2
  la t0, tcm_y
  lw t1, 0(t0)
  li t2, 0xE0000000 + 15
  check_eq t1, t2, 3
  lw t1, 4(t0)
  li t2, 0xE1000000 + 15
  check_eq t1, t2, 4
  pass
