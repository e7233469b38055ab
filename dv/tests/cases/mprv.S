/* mstatus.MPRV (programmer's model, privilege modes; registers, mstatus): PMP entry 0 is a
 * NAPOT region over a 32-byte buffer with no permission, entry 1 the whole address space
 * with R, W and X. In machine mode with MPRV = 1 and MPP = U, a load and a store right
 * after the mstatus write are checked as user accesses (load and store access faults with
 * mtval the address), while a load outside the buffer succeeds and fetch stays in machine
 * mode; with MPP = M the same load succeeds; MPRV = 0 restores machine checks. An MRET to
 * user mode clears MPRV; the trap handler runs with MPP = M, so its accesses are machine
 * accesses whatever MPRV holds. */
#include "od_test.h"

#define PMP_NAPOT  0x18
#define PMP_RWX    0x07
#define MSTATUS_MPRV 0x20000
#define MSTATUS_MPP  0x1800

  .section .data
  .balign 32
guarded:
  .word 0x600d0001, 0, 0, 0, 0, 0, 0, 0
open_word:
  .word 0x0badf00d

  .section .bss
  .balign 4
rec_count:
  .word 0
rec:
  .space 8 * 8

  .text
  .balign 4
handler:
  csrr t3, mcause
  li t4, 8
  beq t3, t4, 2f
  la t1, rec_count
  lw t2, 0(t1)
  slli t4, t2, 3
  add t4, t4, t1
  sw t3, 4(t4)
  csrr t3, mtval
  sw t3, 8(t4)
  addi t2, t2, 1
  sw t2, 0(t1)
  csrr t3, mepc
  addi t3, t3, 4
  csrw mepc, t3
  mret
2:
  jr s9

/* Checks record n: mcause and mtval (a register). */
.macro check_rec n, cause, tval_reg, code
  la t0, rec
  lw t1, 8 * \n(t0)
  check t1, \cause, \code
  lw t1, 8 * \n + 4(t0)
  check_eq t1, \tval_reg, \code + 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s2, guarded
  la s3, open_word
  srli t0, s2, 2
  ori t0, t0, 3
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, ((PMP_NAPOT | PMP_RWX) << 8) | PMP_NAPOT
  csrw pmpcfg0, t0
  /* MPP = U, then MPRV = 1: the next load and store are user accesses */
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  li a0, 7
  csrs mstatus, t0
  lw a0, 0(s2)
  sw a0, 4(s2)
  lw a1, 0(s3)
  check a0, 7, 1
  li t0, 0x0badf00d
  check_eq a1, t0, 2
  check_rec 0, 5, s2, 3
  addi t5, s2, 4
  check_rec 1, 7, t5, 5
  /* MPP = M with MPRV = 1: machine checks */
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  lw a0, 0(s2)
  li t0, 0x600d0001
  check_eq a0, t0, 7
  /* MPRV = 0 with MPP = U: machine checks */
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  lw a0, 0(s2)
  li t0, 0x600d0001
  check_eq a0, t0, 8
  la t0, rec_count
  lw t0, 0(t0)
  check t0, 2, 9
  /* an MRET to user mode clears MPRV */
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  la s9, m_return
  la t0, user_code
  csrw mepc, t0
  mret
user_code:
  ecall
m_return:
  csrr t1, mstatus
  li t0, MSTATUS_MPRV
  and t1, t1, t0
  check t1, 0, 10
  .option pop
  pass
