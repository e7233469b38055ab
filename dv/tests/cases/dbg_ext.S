/* Debug halt with an issued external load (+dbg_check=ext, od_dbg_check_ext; timing chapter,
 * "Accesses outside the DTCMs", row "interrupt entry or debug halt with an external access
 * in E2 or W"; debug halt and register access). The AXI memory agent answers reads after LAT
 * cycles (simulation register axi_slave_ctl word 0), longer than the debugger's halt request
 * takes; after each meeting point the program issues one load at a label, and the debugger
 * requests a halt once the agent has accepted the load's AR:
 *   1 device load (dx_dev): performed once and waited for; the halt request stops issue and
 *     lets E1, E2 and W drain (debug unit, halt request), so the load and the instruction
 *     that entered E1 behind it retire: DBG_DPC is the instruction after that one
 *     (dx_dev + 8), the word is read once by the load (+axi_counts: twice with the read
 *     before the meeting point);
 *   2 memory load (dx_mem): abandoned: DBG_DPC is the load, which runs again after the
 *     resume: the word is read twice;
 *   3 device load from a silent window (dx_silent) at BUSTO = SILENT_TO: the halt waits for
 *     the data-read timeout, whose load access fault is taken before the halt: DBG_DPC is the
 *     trap handler; then the handler, the DTCM and the peripheral region work.
 * The loaded values and the fault (mcause 5, mtval, mepc) are checked by the program and the
 * reference model. */
#include "dbg_check.h"
#include "od_ext.h"

#define LAT 300
#define SILENT_TO 200

  dbgc_go_word
  ext_ctl_data
  ext_trap_data

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 3
  .word EXT_DEV + 0x40, 2, 2
  .word dx_mem_word, 2, 0
  .word EXT_SILENT_DEV, 1, 0
dvar:
  .word 0x31415926

  .section .axidata, "aw"
  .balign 8
  .globl dx_mem_word
dx_mem_word:
  .word 0x27182818, 0

  .text
  .globl ext_trap
  ext_trap_handler

TEST_BEGIN
  .option push
  .option norvc
  ext_trap_on
  li s2, EXT_DEV
  la s3, dx_mem_word
  li s4, EXT_SILENT_DEV
  li a2, 0x600dda7a
  sw a2, 0x40(s2)
  lw t3, 0x40(s2)
  check_eq t3, a2, 1
  ext_rd_latency LAT
  li t3, 0x5a5a5a5a
  sw t3, 0x40(s2)

  dbgc_sync 1
  .globl dx_dev
dx_dev:
  lw a1, 0x40(s2)
  lw t3, -4(sp)             /* slot 0 only, alone: in E1 behind the load, drains */
  lw t4, -8(sp)             /* in D when the halt request comes: not issued */
  check a1, 0x5a5a5a5a, 2

  dbgc_sync 2
  .globl dx_mem
dx_mem:
  lw a1, 0(s3)
  check a1, 0x27182818, 3

  li t2, SILENT_TO
  csrw OD_CSR_BUSTO, t2
  dbgc_sync 3
  .globl dx_silent
dx_silent:
  lw a1, 0(s4)
  la t2, ext_trap_rec
  lw t3, 4(t2)
  check t3, EXT_LOAD_ACCESS, 4
  lw t3, 8(t2)
  check_eq t3, s4, 5
  lw t3, 12(t2)
  la t4, dx_silent
  check_eq t3, t4, 6
  la t2, dvar
  lw t3, 0(t2)
  check t3, 0x31415926, 7
  li t2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(2)
  li t3, 5
  sw t3, 0(t2)
  lw t4, 0(t2)
  check t4, 5, 8
  ext_rd_latency 0
  .option pop
  pass
