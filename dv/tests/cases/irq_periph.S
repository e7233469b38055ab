/* Load-store unit routing of the core-local peripheral region: aligned 32-bit loads and
 * stores reach the interrupt controller's registers (IC_INFO fields; a read after a write
 * sees it); a byte or halfword access there is a load or store access fault, a misaligned
 * word access a misaligned fault. (An unmapped offset answers with an error, a load access
 * fault, which the model cannot predict: it does not model the controller's map.) */
#include "od_irq_test.h"

  .section .bss
  .balign 4
rec_cause:
  .word 0
rec_tval:
  .word 0

  .text
  .balign 4
handler:
  csrr t0, mcause
  la t1, rec_cause
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

.macro expect_fault cause, addr, code
  la t0, rec_cause
  lw t1, 0(t0)
  check t1, \cause, \code
  lw t1, 4(t0)
  check t1, \addr, \code + 1
  sw zero, 0(t0)
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  li s0, OD_IRQ_BASE
  /* IC_INFO: priority bits 4, latency 3, sources 64 or 16 */
  lw a0, OD_IRQ_INFO(s0)
  srli a1, a0, 8
  check a1, 0x34, 1
  andi a1, a0, 0xff
  li a2, 64
  beq a1, a2, 1f
  check a1, 16, 2
1:
  /* write then read back: the read sees the write */
  li a1, 0xf1
  sw a1, OD_IRQ_CTRL(s0)
  lw a2, OD_IRQ_CTRL(s0)
  check a2, 0xf1, 3
  sw zero, OD_IRQ_CTRL(s0)
  li a1, 0x00280000 | 0x3a57
  li s1, OD_IRQ_BASE + OD_IRQ_SRC_CFG(3)
  sw a1, 0(s1)
  lw a2, 0(s1)
  check a2, 0x00283a57, 4
  /* byte and halfword accesses fault */
  lb a3, OD_IRQ_INFO(s0)
  expect_fault OD_EXC_LOAD_ACCESS, OD_IRQ_BASE + OD_IRQ_INFO, 10
  lhu a3, OD_IRQ_CTRL(s0)
  expect_fault OD_EXC_LOAD_ACCESS, OD_IRQ_BASE + OD_IRQ_CTRL, 12
  sb a1, OD_IRQ_CTRL(s0)
  expect_fault OD_EXC_STORE_ACCESS, OD_IRQ_BASE + OD_IRQ_CTRL, 14
  sh a1, OD_IRQ_CTRL(s0)
  expect_fault OD_EXC_STORE_ACCESS, OD_IRQ_BASE + OD_IRQ_CTRL, 16
  /* misaligned word: misaligned before the access fault */
  lw a3, 2(s0)
  expect_fault OD_EXC_LOAD_MISALIGNED, OD_IRQ_BASE + 2, 18
  .option pop
  pass
