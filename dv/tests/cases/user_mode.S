/* Machine and user modes: MRET with MPP = U enters user mode at mepc; user code runs, an
 * access to a machine CSR traps as illegal (cause 2) with mstatus.MPP = U, ECALL from user
 * mode raises cause 8, and the machine-mode handler continues in machine mode. mstatus.MPP
 * holds only M or U. PMP entry 0 opens the whole address space to user mode. */
#include "od_test.h"

  .section .bss
  .balign 4
rec:
  .space 16

  .text
  .balign 4
handler:
  la t1, rec
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mepc
  sw t0, 4(t1)
  csrr t0, mstatus
  sw t0, 8(t1)
  lw t0, 12(t1)
  addi t0, t0, 1
  sw t0, 12(t1)
  csrr t2, mcause
  li t0, 8
  beq t2, t0, 1f
  /* illegal instruction in user mode: skip it and return to user mode */
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  /* ECALL from user mode: continue in machine mode at m_return */
  la t0, m_return
  jr t0

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, rec
  /* MPP is WARL M or U: writing 01 (S) must not read back as 01 */
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  csrr t1, mstatus
  li t0, 0x1800
  and t1, t1, t0
  li t2, 0x0800
  bne t1, t2, 1f
  fail 1
1:
  /* PMP is implemented, so user mode needs a region: entry 0 NAPOT over the whole address
   * space with R, W and X */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  /* enter user mode */
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret

user_code:
  li a1, 7
  addi a1, a1, 1
u_illegal:
  csrr a2, mstatus           /* machine CSR from user mode: illegal */
  addi a1, a1, 1
u_ecall:
  ecall
  fail 2

m_return:
  check a1, 9, 3
  lw a2, 12(s0)
  check a2, 2, 4
  lw a2, 0(s0)
  check a2, 8, 5
  lw a2, 4(s0)
  la a3, u_ecall
  check_eq a2, a3, 6
  lw a2, 8(s0)
  li a3, 0x1800
  and a2, a2, a3
  check a2, 0, 7             /* trap from user mode: MPP = U */
  csrr a2, mscratch          /* back in machine mode: legal */
  .option pop
  pass
