/* Priorities, preemption, tail-chaining and priority morphing, with edge sources set pending
 * by software (IPSET). The common handler logs (ENTER | source, mepc) and (EXIT | source)
 * where EXIT takes the source from mcause, so a wrong mcause after a nested return shows.
 *  1. Source 2 (priority 3) sets source 6 (priority 9): 6 preempts 2 at once. Then it sets
 *     source 3 (priority 3, equal: no preemption) and source 4 (priority 2): at the MRET of 2
 *     both outrank the thread, 3 first: tail-chained (mepc unchanged), then 4.
 *  2. Source 7 (priority 5) sets source 8 at priority 2 with morphing (raise by 1 every 8
 *     cycles up to 8): 8 waits until its effective priority passes 5, then preempts 7.
 *  3. Threshold 4: source 9 at priority 4 waits until the threshold drops to 0. */
#include "od_irq_test.h"

  irq_log_data 32

  .text
  irq_vectors vtab, 16

irq_exception:
  fail 99

irq_action:
  li t1, 2
  beq a0, t1, act2
  li t1, 7
  beq a0, t1, act7
  ret
act2:
  irq_set 6
  .rept 20
  nop
  .endr
  irq_set 4
  irq_set 3
  .rept 20
  nop
  .endr
  ret
act7:
  irq_wr OD_IRQ_SRC_CFG(8), (OD_IRQ_CFG_PRIO(2) | OD_IRQ_CFG_MLIMIT(8) | OD_IRQ_CFG_MSTEP(1) | \
                            OD_IRQ_CFG_MEN | OD_IRQ_CFG_MPERIOD(8))
  irq_set 8
  .rept 100
  nop
  .endr
  ret

TEST_BEGIN
  irq_edge 2, 3
  irq_edge 3, 3
  irq_edge 4, 2
  irq_edge 6, 9
  irq_edge 7, 5
  irq_edge 8, 2
  irq_edge 9, 4
  irq_log_reset
  irq_on vtab
  irq_set 2
  .rept 40
  nop
  .endr
  check_log 0, (LOG_ENTER | 2), 1
  check_log 1, (LOG_ENTER | 6), 2
  check_log 2, (LOG_EXIT | 6), 3
  check_log 3, (LOG_EXIT | 2), 4
  check_log 4, (LOG_ENTER | 3), 5
  check_log 5, (LOG_EXIT | 3), 6
  check_log 6, (LOG_ENTER | 4), 7
  check_log 7, (LOG_EXIT | 4), 8
  check_log_len 8, 9
  /* the tail-chained handlers see the mepc of the interrupted thread */
  la t0, irq_log_buf
  lw t1, 4(t0)
  lw t2, 36(t0)
  check_eq t1, t2, 10
  lw t2, 52(t0)
  check_eq t1, t2, 11

  irq_log_reset
  irq_set 7
  .rept 150
  nop
  .endr
  check_log 0, (LOG_ENTER | 7), 20
  check_log 1, (LOG_ENTER | 8), 21
  check_log 2, (LOG_EXIT | 8), 22
  check_log 3, (LOG_EXIT | 7), 23
  check_log_len 4, 24

  irq_log_reset
  irq_wr OD_IRQ_CTRL, (OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(4))
  irq_set 9
  .rept 20
  nop
  .endr
  check_log_len 0, 30
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  .rept 20
  nop
  .endr
  check_log 0, (LOG_ENTER | 9), 31
  check_log_len 2, 32
  pass
