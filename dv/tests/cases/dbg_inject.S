/* Rules of instruction injection at the top level (debug-unit chapter, "Instruction injection":
 * counters and exceptions; register map version 3), with od_dbg_check_sequence
 * (+dbg_check=inject). The program selects events for mhpmcounter3..6 (fetch-empty cycles,
 * flushes from W, E1 redirects, divide stalls: events an injected FENCE.I, taken branch and
 * divide would raise in a program, and which the halted cycles would raise), writes
 * known values into mepc, mcause, mtval and mstatus (MIE set, MPIE and MPP clear: a trap would
 * change all three), records what each reads back in inj_csr and waits at meeting point 1. The
 * debugger then runs injections that retire and injections that raise exceptions (absent and
 * read-only CSRs, a misaligned ITCM load, a load access fault on AXI, ECALL, EBREAK, MRET, an
 * illegal encoding) and checks PSLVERR, DBG_STATUS.INJ_EXC and INJ_CODE, that nothing was
 * written, that mepc, mcause, mtval, mstatus and DBG_DPC are unchanged and that minstret and the
 * event counters kept their values over the whole halt; last it writes minstret. After the
 * resume the program checks its trap CSRs again and that minstret continues from the written
 * value, then enters user mode and waits at meeting point 2, where an M-mode CSR read
 * succeeds (an injected CSR access is checked at machine privilege), injections raise the
 * exceptions of user mode (ECALL with code 8, WFI) and, last, a misaligned store; after the
 * resume its own ECALL must trap from user mode (mcause 8, MPP = U: the injections changed no
 * privilege) and the word the faulting store did not write is checked. */
#include "dbg_check.h"

#define MINSTRET_WRITTEN 0x100

  dbgc_go_word

  .section .data
  .balign 8
  .globl inj_csr
inj_csr:                      /* mepc, mcause, mtval, mstatus as read back by the program */
  .fill 4, 4, 0
  .globl inj_row
inj_row:                      /* an 8-byte row: a word at +6 crosses into the next row */
  .word 0x01234567
  .word 0x89ABCDEF
  .word 0x76543210
  .word 0xFEDCBA98
  .globl inj_set
inj_set:                      /* mepc, mcause, mtval, mstatus written by the program */
  .word 0x80001234
  .word 0x00000007
  .word 0x13572468
  .word 0x00002008

  .section .axidata, "aw"
  .balign 8
  .globl inj_axi
inj_axi:
  .word 0xA5A55A5A
  .word 0x0F0F0F0F

TEST_BEGIN
  li t0, 1
  csrw OD_CSR_MHPMEVENT3, t0  /* HPM_FETCH_EMPTY */
  li t0, 13
  csrw OD_CSR_MHPMEVENT4, t0  /* HPM_FLUSH_W */
  li t0, 6
  csrw OD_CSR_MHPMEVENT5, t0  /* HPM_MISPREDICT */
  li t0, 9
  csrw OD_CSR_MHPMEVENT6, t0  /* HPM_DIV_BUSY */
  csrw OD_CSR_MCOUNTINHIBIT, zero
  li s8, 7                    /* x24: a divisor for the program buffer */
  li s9, 0x0BADF00D           /* x25: a load destination that must stay unchanged */
  la s2, inj_set
  la s3, inj_csr
  lw t0, 0(s2)
  csrw mepc, t0
  lw t0, 4(s2)
  csrw mcause, t0
  lw t0, 8(s2)
  csrw mtval, t0
  lw t0, 12(s2)
  csrw mstatus, t0
  csrr t0, mepc
  sw t0, 0(s3)
  csrr t0, mcause
  sw t0, 4(s3)
  csrr t0, mtval
  sw t0, 8(s3)
  csrr t0, mstatus
  sw t0, 12(s3)
  dbgc_sync 1
  csrr t3, minstret
  /* the trap CSRs as before the halt */
  csrr t0, mepc
  lw t1, 0(s3)
  check_eq t0, t1, 1
  csrr t0, mcause
  lw t1, 4(s3)
  check_eq t0, t1, 2
  csrr t0, mtval
  lw t1, 8(s3)
  check_eq t0, t1, 3
  csrr t0, mstatus
  lw t1, 12(s3)
  check_eq t0, t1, 4
  /* minstret continues from the debugger's value */
  li t0, MINSTRET_WRITTEN
  bltu t3, t0, 1f
  addi t0, t0, 64
  bgeu t3, t0, 1f
  check s9, 0x0BADF00D, 8
  /* user mode: PMP entry 0 opens the address space, MRET to u_wait with MPP = U */
  la t0, u_handler
  csrw mtvec, t0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, u_wait
  csrw mepc, t0
  mret
  .balign 4
u_wait:
  dbgc_sync 2
  ecall                       /* from user mode: cause 8, unless an injection changed it */
  fail 9
u_back:
  csrr t0, mcause
  check t0, 8, 10
  csrr t0, mepc
  la t1, u_wait
  bltu t0, t1, 2f
  li t0, 0x1800
  csrr t1, mstatus
  and t1, t1, t0
  check t1, 0, 11             /* MPP = U: the trap came from user mode */
  /* the faulting store wrote nothing */
  la t0, inj_row
  lw t1, 4(t0)
  li t2, 0x89ABCDEF
  check_eq t1, t2, 5
  lw t1, 8(t0)
  li t2, 0x76543210
  check_eq t1, t2, 6
  pass
1:
  fail 7
2:
  fail 12

  .balign 4
u_handler:
  la t0, u_back
  jr t0
