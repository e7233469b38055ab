/* Debug unit features on a running program (debug-unit chapter), driven by the testbench's
 * debug sequence (od_dbg_sequence.run_features, started by the symbol dbg_feat_go): the
 * debugger halts the program while it polls dbg_go, reads and writes FP registers, CSRs,
 * accumulators and pointer registers and runs program-buffer instructions by instruction
 * injection (an absent CSR and an ECALL fail), reads every field of p6 (p, m, b, l, mode) as
 * the program set it and writes it with the values of dbg_ptr6, then sets dbg_go and arms
 * watchpoints in turn: the X load of dbg_wp_x, the Y word dbg_wp_y of a dual X/Y load, and the
 * store to dbg_wp_st through a masked address; each halts after the access retires, at the
 * model's next pc. Then debugger accesses to the AXI memory, outside every window and to a
 * device slower than the memory timeout, which must not hold the next TCM access. Last, with EBREAK_HALT the EBREAK at dbg_ebreak halts the core at its own
 * pc; resumed with the halt off, it takes the breakpoint exception, whose handler skips it.
 * The program checks the loaded values, the store, the handler's count, the fields of p6 (PGET
 * of each against dbg_ptr6) and that the injected instructions, which all write x1, left the
 * flags of x1 unchanged: PGET into x1 predicated on Z(x1), set by x1 = 0 before the halt. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 8
  .globl dbg_go
  .globl dbg_feat_go
dbg_go:
dbg_feat_go:
  .word 0
  .word 0
  .globl dbg_wp_x
dbg_wp_x:
  .word 0x1111A000
  .word 0x1111A004
  .globl dbg_wp_st
dbg_wp_st:
  .word 0
  .word 0
  /* p6 fields p, m, b, l, mode the debugger writes while halted */
  .globl dbg_ptr6
dbg_ptr6:
  .word 0x12345678
  .word 0xFFFFFFF8
  .word 0x00008000
  .word 0x00000100
  .word 2
  .section .ydata, "aw"
  .balign 8
  .globl dbg_wp_y
dbg_wp_y:
  .word 0x2222B000
  .word 0x2222B004

  .text
  .balign 4
handler:
  /* the breakpoint exception of the EBREAK once the debugger has turned the halt off */
  csrr t6, mcause
  li t5, 3
  bne t6, t5, 1f
  addi s9, s9, 1
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
1:
  fail 9

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  li s9, 0
  la s2, dbg_wp_x
  la s3, dbg_wp_y
  la s4, dbg_wp_st
  la s5, dbg_go
  /* values the debugger reads: f5, a1, p0 and p4 */
  li t0, 0x3FC00000
  fmv.w.x f5, t0
  li t0, 0x7654321
  acc_wlo 1, 5
  li t0, 0x12
  acc_whi 1, 5
  mv t1, s2
  pset 0, 6
  mv t1, s3
  pset 4, 6
  /* every field of p6, which the debugger reads and then writes */
  li t1, 0x100
  pset 6, 6
  li t1, 4
  mset 6, 6
  li t1, 0x2000
  bset 6, 6
  li t1, 0x40
  lset 6, 6
  li t1, 1
  pmode 6, 6
  /* x1 = 0: Z(x1) set; every injected instruction writes x1 and no flag */
  mv s10, ra
  li ra, 0
  /* wait for the debugger */
  .globl dbg_wait_go
dbg_wait_go:
wait_go:
  lw t0, 0(s5)
  beqz t0, wait_go
  /* x1 still 0 with Z(x1) set: the predicated PGET runs */
  check ra, 0, 5
  pgetf 1, 6, 1, 9
  la t2, dbg_ptr6
  lw t0, 4(t2)
  check_eq ra, t0, 6
  mv ra, s10
  /* the fields the debugger wrote */
  pgetf 6, 6, 0
  lw t0, 0(t2)
  check_eq t1, t0, 7
  pgetf 6, 6, 2
  lw t0, 8(t2)
  check_eq t1, t0, 8
  pgetf 6, 6, 3
  lw t0, 12(t2)
  check_eq t1, t0, 10
  pgetf 6, 6, 4
  lw t0, 16(t2)
  check_eq t1, t0, 11
  /* watchpoint 1: the X load */
  lw a0, 0(s2)
  addi a2, a0, 1
  /* watchpoint 2: the Y word of a dual X/Y load (X dbg_wp_x through p0, Y dbg_wp_y through
   * p4) */
  plxy 10, 11, 0, 0, 0
  /* watchpoint 3: the store, through a masked address */
  sw a2, 0(s4)
  lw a3, 0(s4)
  .globl dbg_ebreak
dbg_ebreak:
  ebreak
  .option pop
  li t0, 0x1111A000
  check_eq a0, t0, 1
  li t0, 0x2222B000
  check_eq a1, t0, 2
  li t0, 0x1111A001
  check_eq a3, t0, 3
  li t0, 1
  check_eq s9, t0, 4
  pass
