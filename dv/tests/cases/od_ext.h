/* od_ext.h: helpers of the programs on accesses outside the DTCMs (timing chapter, "Accesses
 * outside the DTCMs"; programmer's model, "Memory attributes").
 *
 * Addresses of the testbench's AXI map: EXT_DEV the device window (device attribute, answered
 * OKAY), EXT_MEM the memory window (memory attribute; the program's .axidata is there),
 * EXT_ERR an address the AXI memory agent answers SLVERR, EXT_SILENT_DEV and EXT_SILENT_MEM
 * silent windows (a read is never answered, which also holds back every later AXI read:
 * AXI4 orders the responses of one ID), EXT_LATE the late window (reads answered
 * EXT_LATE_LATENCY cycles after their AR, data 0).
 * ext_ctl_data defines the AXI memory agent's simulation registers axi_slave_ctl: word 0 the
 * read latency L (AR handshake to R handshake, 0: the run's setting), word 1 the write
 * response latency (last W handshake to B handshake), word 2 an AW hold (a new value holds
 * AW ready low for its bits [15:0] cycles). The agent reads them every cycle from the
 * reference model, which has them once the store retires. ext_rd_latency, ext_b_latency and
 * ext_aw_hold write them (t5, t6).
 * ext_trap_data and ext_trap_handler: an exception handler that records mcycle at entry (its
 * first instruction), mcause, mtval and mepc, counts the entries, and returns to mepc + 4;
 * ext_trap_on makes it the direct-mode trap vector (t0).
 * ext_wq_entries rd: Cfg.wq_entries of the configuration the program runs on (4 at
 * npu-control, 2 at sensor-hub), told apart by the interrupt controller's source count.
 */
#ifndef OD_EXT_H
#define OD_EXT_H

#include "od_timing.h"
#include "od_irq.h"

#ifndef OD_CSR_BUSTO
#define OD_CSR_BUSTO 0x7C4
#endif

#define EXT_DEV          0xA0000000
#define EXT_MEM          0x90000000
#define EXT_ERR          0x90010000
#define EXT_SILENT_DEV   0xA0002000
#define EXT_SILENT_MEM   0x98000000
#define EXT_LATE         0xA0003000
#define EXT_LATE_LATENCY 2000
/* mcause of a load access fault */
#define EXT_LOAD_ACCESS  5

.macro ext_ctl_data
  .pushsection .data
  .balign 4
  .globl axi_slave_ctl
axi_slave_ctl:
  .word 0, 0, 0
  .popsection
.endm

.macro ext_rd_latency l
  la t5, axi_slave_ctl
  li t6, \l
  sw t6, 0(t5)
.endm

.macro ext_b_latency l
  la t5, axi_slave_ctl
  li t6, \l
  sw t6, 4(t5)
.endm

/* seq tells two holds of the same length apart */
.macro ext_aw_hold cycles, seq
  la t5, axi_slave_ctl
  li t6, ((\seq) << 16) | (\cycles)
  sw t6, 8(t5)
.endm

.macro ext_trap_data
  .pushsection .bss
  .balign 4
  .globl ext_trap_rec
ext_trap_rec:
  .space 20                 /* mcycle at entry, mcause, mtval, mepc, entries */
  .popsection
.endm

/* The handler's first instruction reads mcycle, so the entry cycle of every trap is measured
 * the same way. Uses t0, t1 and t2 (the programs keep nothing there across a trap). */
.macro ext_trap_handler
  .balign 4
ext_trap:
  csrr t0, mcycle
  la t1, ext_trap_rec
  sw t0, 0(t1)
  csrr t0, mcause
  sw t0, 4(t1)
  csrr t0, mtval
  sw t0, 8(t1)
  csrr t0, mepc
  sw t0, 12(t1)
  lw t2, 16(t1)
  addi t2, t2, 1
  sw t2, 16(t1)
  addi t0, t0, 4
  csrw mepc, t0
  mret
.endm

.macro ext_trap_on
  la t0, ext_trap
  csrw mtvec, t0
.endm

.macro ext_wq_entries rd
  li \rd, OD_IRQ_BASE + OD_IRQ_INFO
  lw \rd, 0(\rd)
  andi \rd, \rd, 0xff
  sltiu \rd, \rd, 17        /* 1 at sensor-hub (16 sources) */
  slli \rd, \rd, 1
  sub \rd, zero, \rd
  addi \rd, \rd, 4          /* 4 - 2 * (sources <= 16) */
.endm

#endif
