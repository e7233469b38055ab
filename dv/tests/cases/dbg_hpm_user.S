/* Injected accesses to every event counter while halted in user mode (debug-unit chapter,
 * "Instruction injection": an injected CSR access is checked at machine privilege), with
 * od_dbg_check_sequence (+dbg_check=hpm_user, od_dbg_check_hpm_user). The program opens the
 * address space to user mode (PMP entry 0), sets mtvec to its handler (which must read back
 * as written, direct mode: code 4), enters user mode and waits at meeting point 1,
 * where the debugger writes mcountinhibit (every event counter inhibited), mhpmeventK,
 * mhpmcounterK and mhpmcounterKh of every counter of the configuration, and reads them back.
 * After the resume the program's ECALL traps from user mode (mcause 8, code 1) and the
 * machine-mode code checks every value the debugger wrote (codes 10 + K: event, 30 + K:
 * counter, 50 + K: high half, 2: mcountinhibit): the injections took effect, and the
 * inhibited counters held them. The number of counters is told by the end of the X DTCM
 * (__stack_top: 4 KB in sensor-hub, 4 counters; else 8). */
#include "dbg_check.h"

#define SENSOR_HUB_STACK_TOP 0x80101000

  dbgc_go_word

/* check_counter k: the debugger's values of counter k (od_dbg_check_hpm_user) */
.macro check_counter k
  csrr t0, 0x320 + \k
  check t0, \k - 2, 10 + \k
  csrr t0, 0xB00 + \k
  li t1, 0x5A000000 | (\k << 8) | 0x33
  check_eq t0, t1, 30 + \k
  csrr t0, 0xB80 + \k
  check t0, 0x100 | \k, 50 + \k
.endm

/* 32-bit code from main on: a .balign under norvc leaves no alignment for the linker to
 * redo, so a compressed alignment fill before it, deleted by the linker's relaxation, would
 * move u_handler off its word boundary (mtvec.BASE drops bits 1:0). */
  .option push
  .option norvc
TEST_BEGIN
  csrw OD_CSR_MCOUNTINHIBIT, zero
  la t0, u_handler
  csrw mtvec, t0
  csrr t1, mtvec
  check_eq t1, t0, 4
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
  dbgc_sync 1
  ecall
  fail 3
  .balign 4
u_handler:
  csrr t0, mcause
  check t0, 8, 1
  la t3, __stack_top
  li t4, SENSOR_HUB_STACK_TOP
  li s2, 0x78                  /* counters 3..6 */
  beq t3, t4, 1f
  li s2, 0x7f8                 /* counters 3..10 */
1:
  csrr t0, OD_CSR_MCOUNTINHIBIT
  check_eq t0, s2, 2
  check_counter 3
  check_counter 4
  check_counter 5
  check_counter 6
  beq t3, t4, 2f
  check_counter 7
  check_counter 8
  check_counter 9
  check_counter 10
2:
  .option pop
  pass
