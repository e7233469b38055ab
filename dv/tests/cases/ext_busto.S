/* The data-read timeout of the AXI master port (registers chapter, BUSTO; timing chapter,
 * "Accesses outside the DTCMs", rows "data-read timeout" and "load through the AXI master
 * port"). An AXI load whose R beat has not come BUSTO cycles after its grant g takes a
 * precise load access fault in g + BUSTO + OD_SPEC_BUSTO_FAULT; an error response in cycle r
 * (r = g + 1 + L with the AR accepted at once) faults in r + OD_SPEC_AXI_ERR_FAULT. Both are
 * measured the same way, from an mcycle read before the load to the handler's first
 * instruction (ext_trap_handler), so their difference is exact:
 *   timeout - error = BUSTO + OD_SPEC_BUSTO_FAULT - (1 + L + OD_SPEC_AXI_ERR_FAULT), L = 1.
 * Checks: BUSTO reads OD_SPEC_BUSTO_RESET after reset; a write below OD_SPEC_BUSTO_MIN sets
 * OD_SPEC_BUSTO_MIN, bits 31:16 read 0. Loads from the late window (answered after
 * EXT_LATE_LATENCY cycles) time out at BUSTO = 16, 40 and the reset value; each late R beat is
 * dropped when it comes, and the next AXI load, after it, returns its own data. Last, a load
 * from each silent window (never answered) times out at BUSTO = 40, with the same figure;
 * DTCM, peripheral and AXI store accesses go on after them. Every fault: mcause 5, mtval the
 * address, mepc the load. */
#include "od_ext.h"

#define LAT 1
#define REF_COST (1 + LAT + OD_SPEC_AXI_ERR_FAULT)

  ext_ctl_data
  ext_trap_data

  .data
  .balign 4
dvar:
  .word 0x76543210

  .text
  ext_trap_handler

/* dst = cycles from the mcycle read before the load at label lbl to the handler's entry;
 * checks mcause, mtval = addr register, mepc = lbl (codes code .. code + 2) */
.macro timed_fault dst, base, lbl, code
  .balign 8
  csrr s6, mcycle
\lbl:
  lw a1, 0(\base)
  la t2, ext_trap_rec
  lw \dst, 0(t2)
  sub \dst, \dst, s6
  lw t3, 4(t2)
  check t3, EXT_LOAD_ACCESS, \code
  lw t3, 8(t2)
  check_eq t3, \base, \code + 1
  lw t3, 12(t2)
  la t4, \lbl
  check_eq t3, t4, \code + 2
.endm

/* a delay longer than the late window's latency: the late R beat has come and gone */
.macro wait_late
  li t2, EXT_LATE_LATENCY
.Lw\@:
  addi t2, t2, -1
  bnez t2, .Lw\@
.endm

/* the late-window timeout at the current BUSTO = busto against the error reference */
.macro late_case busto, lbl, code
  timed_fault s7, s3, \lbl, \code
  sub t2, s7, s8
  check t2, (\busto) + OD_SPEC_BUSTO_FAULT - REF_COST, \code + 3
  wait_late
  lw a1, 0(s4)
  check_eq a1, s9, \code + 4
.endm

TEST_BEGIN
  .option push
  .option norvc
  ext_trap_on
  li s2, EXT_ERR
  li s3, EXT_LATE
  li s4, EXT_DEV
  li s9, 0x2468ace0
  sw s9, 0(s4)
  lw a1, 0(s4)
  check_eq a1, s9, 1
  ext_rd_latency LAT

  /* BUSTO: reset value, minimum, width */
  csrr t2, OD_CSR_BUSTO
  check t2, OD_SPEC_BUSTO_RESET, 2
  li t2, 5
  csrw OD_CSR_BUSTO, t2
  csrr t2, OD_CSR_BUSTO
  check t2, OD_SPEC_BUSTO_MIN, 3
  li t2, 0xffff0028
  csrw OD_CSR_BUSTO, t2
  csrr t2, OD_CSR_BUSTO
  check t2, 40, 4
  li t2, 0x00012345
  csrw OD_CSR_BUSTO, t2
  csrr t2, OD_CSR_BUSTO
  check t2, 0x2345, 5
  li t2, OD_SPEC_BUSTO_RESET
  csrw OD_CSR_BUSTO, t2

  /* the error reference: SLVERR after L cycles */
  timed_fault s8, s2, ld_err, 10

  /* the late window at BUSTO = 16, 40 and the reset value */
  li t2, 16
  csrw OD_CSR_BUSTO, t2
  late_case 16, ld_late16, 20
  li t2, 40
  csrw OD_CSR_BUSTO, t2
  late_case 40, ld_late40, 30
  li t2, OD_SPEC_BUSTO_RESET
  csrw OD_CSR_BUSTO, t2
  late_case OD_SPEC_BUSTO_RESET, ld_late_rst, 40

  /* silent windows, device and memory attribute, at BUSTO = 40: the last AXI reads */
  li t2, 40
  csrw OD_CSR_BUSTO, t2
  li s5, EXT_SILENT_DEV
  timed_fault s7, s5, ld_silent_dev, 50
  sub t2, s7, s8
  check t2, 40 + OD_SPEC_BUSTO_FAULT - REF_COST, 53
  li s5, EXT_SILENT_MEM + 8
  timed_fault s7, s5, ld_silent_mem, 60
  sub t2, s7, s8
  check t2, 40 + OD_SPEC_BUSTO_FAULT - REF_COST, 63
  la t2, ext_trap_rec
  lw t2, 16(t2)
  check t2, 6, 64

  /* accesses that do not read through the AXI master port go on */
  la t2, dvar
  lw t3, 0(t2)
  check t3, 0x76543210, 70
  li t2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(2)
  li t3, 3
  sw t3, 0(t2)
  lw t4, 0(t2)
  check t4, 3, 71
  sw t3, 16(s4)
  ext_rd_latency 0
  .option pop
  pass
