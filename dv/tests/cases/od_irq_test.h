/* od_irq_test.h: assembly helpers of the interrupt test programs.
 *
 * irq_vectors name, nsrc: a vectored table (mtvec mode 1) whose word for source i jumps to a
 * 16-byte stub that pushes a 64-byte frame, saves t0, and enters irq_common with the stub's
 * address; irq_common finds the source from it (so a wrong vector shows as a wrong source),
 * saves ra, a0..a5 and t1..t6, appends (ENTER | source) and mepc to the log, calls the
 * program's irq_action with a0 = source, appends (EXIT | source), restores and returns with
 * MRET. Exceptions (word 0) go to irq_exception, which the program defines. The log is
 * appended with mstatus.MIE cleared, so a preempting handler cannot interleave. No save of
 * the DSP state: the shadow stack keeps it.
 * irq_reg rd, offset: rd = address of a controller register; irq_wr offset, value and
 * irq_rd rd, offset use t5 and t6.
 */
#ifndef OD_IRQ_TEST_H
#define OD_IRQ_TEST_H

#include "od_test.h"
#include "od_irq.h"

#define LOG_ENTER 0x100
#define LOG_EXIT  0x200

.macro irq_wr offset, value
  li t5, OD_IRQ_BASE + (\offset)
  li t6, \value
  sw t6, 0(t5)
.endm

.macro irq_wr_reg offset, reg
  li t5, OD_IRQ_BASE + (\offset)
  sw \reg, 0(t5)
.endm

.macro irq_rd rd, offset
  li t5, OD_IRQ_BASE + (\offset)
  lw \rd, 0(t5)
.endm

/* Enables presentation (threshold 0), mie.MEIE and mstatus.MIE; vectored mtvec = table. */
.macro irq_on table
  la t5, \table
  ori t5, t5, 1
  csrw mtvec, t5
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  li t5, OD_MIE_MEIE
  csrs mie, t5
  csrsi mstatus, OD_MSTATUS_MIE
.endm

/* Edge source src with priority prio, enabled. */
.macro irq_edge src, prio
  irq_wr OD_IRQ_SRC_CFG(\src), \prio
  irq_rd t4, OD_IRQ_TRIG((\src) >> 5)
  li t6, 1 << ((\src) & 31)
  or t4, t4, t6
  irq_wr_reg OD_IRQ_TRIG((\src) >> 5), t4
  irq_rd t4, OD_IRQ_IE((\src) >> 5)
  li t6, 1 << ((\src) & 31)
  or t4, t4, t6
  irq_wr_reg OD_IRQ_IE((\src) >> 5), t4
.endm

.macro irq_set src
  irq_wr OD_IRQ_IPSET((\src) >> 5), 1 << ((\src) & 31)
.endm

.macro irq_vectors name, nsrc
  .option push
  .option norvc
  OD_IRQ_VECTORS_HEAD \name, irq_exception
  .set .Lirq_vi, 0
  .rept \nsrc
  j irq_stubs + 16 * .Lirq_vi
  .set .Lirq_vi, .Lirq_vi + 1
  .endr
  .balign 16
irq_stubs:
  .rept \nsrc
  addi sp, sp, -64
  sw t0, 0(sp)
  auipc t0, 0
  j irq_common
  .endr
irq_common:
  sw ra, 4(sp)
  sw a0, 8(sp)
  sw a1, 12(sp)
  sw a2, 16(sp)
  sw a3, 20(sp)
  sw a4, 24(sp)
  sw a5, 28(sp)
  sw t1, 32(sp)
  sw t2, 36(sp)
  sw t3, 40(sp)
  sw t4, 44(sp)
  sw t5, 48(sp)
  sw t6, 52(sp)
  la t1, irq_stubs + 8
  sub a0, t0, t1
  srli a0, a0, 4
  ori a1, a0, LOG_ENTER
  csrr a2, mepc
  call irq_log
  call irq_action
  csrr a0, mcause
  addi a0, a0, -OD_IRQ_CAUSE_BASE
  slli a0, a0, 1
  srli a0, a0, 1
  ori a1, a0, LOG_EXIT
  li a2, 0
  call irq_log
  lw ra, 4(sp)
  lw a0, 8(sp)
  lw a1, 12(sp)
  lw a2, 16(sp)
  lw a3, 20(sp)
  lw a4, 24(sp)
  lw a5, 28(sp)
  lw t1, 32(sp)
  lw t2, 36(sp)
  lw t3, 40(sp)
  lw t4, 44(sp)
  lw t5, 48(sp)
  lw t6, 52(sp)
  lw t0, 0(sp)
  addi sp, sp, 64
  mret
/* Appends a1 and a2 to the log (two words per record); uses t1, t2. */
irq_log:
  csrci mstatus, OD_MSTATUS_MIE
  la t1, irq_log_ptr
  lw t2, 0(t1)
  sw a1, 0(t2)
  sw a2, 4(t2)
  addi t2, t2, 8
  sw t2, 0(t1)
  csrsi mstatus, OD_MSTATUS_MIE
  ret
  .option pop
.endm

/* Log storage for n records, and its reset (uses t0, t1). */
.macro irq_log_data n
  .pushsection .bss
  .balign 4
irq_log_ptr:
  .space 4
irq_log_buf:
  .space 8 * \n
  .popsection
.endm

.macro irq_log_reset
  la t0, irq_log_ptr
  la t1, irq_log_buf
  sw t1, 0(t0)
.endm

/* Fails with code unless log record k has first word val. Uses t0, t6. */
.macro check_log k, val, code
  la t0, irq_log_buf
  lw t0, 8 * (\k)(t0)
  check t0, \val, \code
.endm

/* Fails with code unless the log holds exactly n records. Uses t0, t1, t6. */
.macro check_log_len n, code
  la t0, irq_log_ptr
  lw t0, 0(t0)
  la t1, irq_log_buf + 8 * (\n)
  check_eq t0, t1, \code
.endm

#endif
