/* All 16 priority levels and the 5-bit running level, the handler table and LBCTL.LOCK in
 * the frame (interrupt controller and trap unit chapter, priority levels and the running
 * level, handler table; shadow-stack chapter, frame word 9).
 * Phase 1: source 5 at level 0 interrupts thread code; in its handler source 6, also level 0,
 * is set and does not preempt (an equal level), source 7 at level 1 is set and preempts; after
 * the return of source 5, source 6 is tail-chained. Phase 2: source 9 (level 14) is preempted
 * by source 8 (level 15); in the handler of 8, source 11 (level 15) is set and waits, and the
 * MRET of 8 tail-chains into it (15 beats the returned-to level 14). Phase 3: source 10 has
 * its SRC_VEC entry with HWV set: it enters its own handler h10, not the table word (the
 * table word's stub would log it). Phase 4: with LBCTL.LOCK set by LB.LOCK in thread code,
 * the handler of source 12 reads frame word 9 of the thread's frame (SHWSEL 9, SHWDATA):
 * bit 12 holds the lock bit. The log of entries and exits and the recorded values are
 * checked. */
#include "od_irq_test.h"
#include "od_hwloop_asm.h"

  irq_log_data 32

  .section .bss
  .balign 4
hwv_flag:
  .space 4
frame_w9:
  .space 4

  .text
  .balign 512
  irq_vectors vtab, 16

irq_exception:
  fail 90

/* Handler of source 10 through its table entry: marks hwv_flag (mscratch holds its address)
 * and returns; no other register is changed. */
  .balign 4
h10:
  csrrw t0, mscratch, t0
  sw t0, 0(t0)
  csrrw t0, mscratch, t0
  mret

irq_action:
  addi sp, sp, -16
  sw ra, 0(sp)
  li t1, 5
  beq a0, t1, act5
  li t1, 9
  beq a0, t1, act9
  li t1, 8
  beq a0, t1, act8
  li t1, 12
  beq a0, t1, act12
  j act_done
act5:
  irq_set 6
  .rept 30
  nop
  .endr
  irq_set 7
  .rept 30
  nop
  .endr
  j act_done
act9:
  irq_set 8
  .rept 30
  nop
  .endr
  j act_done
act8:
  irq_set 11
  .rept 30
  nop
  .endr
  j act_done
act12:
  li t1, 9
  csrw OD_CSR_SHWSEL, t1
  csrr t1, OD_CSR_SHWDATA
  la t2, frame_w9
  sw t1, 0(t2)
act_done:
  lw ra, 0(sp)
  addi sp, sp, 16
  ret

TEST_BEGIN
  irq_edge 5, 0
  irq_edge 6, 0
  irq_edge 7, 1
  irq_edge 8, 15
  irq_edge 9, 14
  irq_edge 10, 3
  irq_edge 11, 15
  irq_edge 12, 2
  irq_log_reset
  irq_on vtab

  /* phase 1: level 0 interrupts thread code, only a higher level preempts it */
  irq_set 5
  .rept 120
  nop
  .endr
  check_log 0, (LOG_ENTER | 5), 1
  check_log 1, (LOG_ENTER | 7), 2
  check_log 2, (LOG_EXIT | 7), 3
  check_log 3, (LOG_EXIT | 5), 4
  check_log 4, (LOG_ENTER | 6), 5
  check_log 5, (LOG_EXIT | 6), 6
  check_log_len 6, 7

  /* phase 2: level 15 over 14, an equal 15 waits and tail-chains */
  irq_log_reset
  irq_set 9
  .rept 120
  nop
  .endr
  check_log 0, (LOG_ENTER | 9), 10
  check_log 1, (LOG_ENTER | 8), 11
  check_log 2, (LOG_EXIT | 8), 12
  check_log 3, (LOG_ENTER | 11), 13
  check_log 4, (LOG_EXIT | 11), 14
  check_log 5, (LOG_EXIT | 9), 15
  check_log_len 6, 16

  /* phase 3: hardware vectoring through SRC_VEC */
  irq_log_reset
  la t0, hwv_flag
  csrw mscratch, t0
  la t0, h10
  ori t0, t0, OD_IRQ_VEC_HWV
  li t1, OD_IRQ_BASE + OD_IRQ_SRC_VEC(10)
  sw t0, 0(t1)
  irq_set 10
  .rept 40
  nop
  .endr
  la t0, hwv_flag
  lw t1, 0(t0)
  check_eq t1, t0, 20
  check_log_len 0, 21

  /* phase 4: LBCTL.LOCK of the interrupted context in frame word 9 */
  irq_log_reset
  lb_lock
  irq_set 12
  .rept 60
  nop
  .endr
  lb_unlock
  check_log_len 2, 30
  la t0, frame_w9
  lw t1, 0(t0)
  li t2, 0x200000  /* bit 21: LBCTL.LOCK (DSPFLAGS layout, then SV in bit 20) */
  and t1, t1, t2
  check_eq t1, t2, 31
  pass
