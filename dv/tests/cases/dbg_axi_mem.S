/* Debugger memory accesses (debug-unit chapter, DBG_ACMD space 3, memory timeout, memory-access
 * router), driven by the testbench's od_dbg_mem_sequence while this program polls dbgm_go:
 * AXI memory reads and a write through the bus interface unit, a read past the memory timeout
 * (the device window answers after +axi_dev_latency cycles), TCM reads after it and, with
 * +axi_traffic, under the AXI slave's traffic, each timed; then the debugger sets dbgm_go and
 * resumes. The program checks the word the debugger wrote into the AXI memory. */
#include "od_test.h"

  .section .axidata, "aw"
  .balign 8
  .globl dbgm_axi
dbgm_axi:
  .word 0x11223344
  .word 0x55667788
  .word 0x99aabbcc
  .word 0

  .section .data
  .balign 4
  .globl dbgm_go
dbgm_go:
  .word 0
  .globl dbgm_tcm
dbgm_tcm:
  .word 0x0badcafe

TEST_BEGIN
  la t0, dbgm_go
  li t2, 0
1:
  addi t2, t2, 1
  lw t1, 0(t0)
  beqz t1, 1b
  la t0, dbgm_axi
  lw t1, 12(t0)
  li t2, 0xD0D01234
  check_eq t1, t2, 1
  lw t1, 0(t0)
  li t2, 0x11223344
  check_eq t1, t2, 2
  pass
