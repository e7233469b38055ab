/* Interrupt enables: an edge source pending and enabled at the controller is not entered
 * while mstatus.MIE = 0 (M mode), while mie.MEIE = 0, while IC_CTRL.EN = 0, while its level
 * is at or below IC_CTRL.THRESH, or while its IE bit is 0; each time it enters at once when
 * the blocking enable is restored. IC_STATUS, IP and ACTIVE are read while the request waits
 * (the reference model predicts every read and every entry). */
#include "od_irq_test.h"

  irq_log_data 8

  .text
  irq_vectors vtab, 4

irq_exception:
  fail 99

irq_action:
  ret

/* Waits long enough for any legal entry to have happened (the entry bound is 12 cycles). */
.macro settle
  .rept 24
  nop
  .endr
.endm

/* Source 2 pending and blocked: no entry yet, then the entry after the enable is restored. */
.macro expect_blocked_then_taken code
  settle
  check_log_len 0, \code
  irq_rd t0, OD_IRQ_IP(0)
  andi t0, t0, 4
  check t0, 4, \code + 1
  irq_rd t0, OD_IRQ_STATUS
  irq_rd t0, OD_IRQ_ACTIVE(0)
  check t0, 0, \code + 2
.endm

.macro expect_taken code
  settle
  check_log 0, (LOG_ENTER | 2), \code
  check_log 1, (LOG_EXIT | 2), \code + 1
  check_log_len 2, \code + 2
  irq_log_reset
.endm

TEST_BEGIN
  irq_log_reset
  irq_on vtab
  irq_edge 2, 6
  /* mstatus.MIE = 0 in M mode */
  csrci mstatus, OD_MSTATUS_MIE
  irq_set 2
  expect_blocked_then_taken 10
  csrsi mstatus, OD_MSTATUS_MIE
  expect_taken 20
  /* mie.MEIE = 0 */
  li t0, OD_MIE_MEIE
  csrc mie, t0
  irq_set 2
  expect_blocked_then_taken 30
  li t0, OD_MIE_MEIE
  csrs mie, t0
  expect_taken 40
  /* IC_CTRL.EN = 0 */
  irq_wr OD_IRQ_CTRL, 0
  irq_set 2
  expect_blocked_then_taken 50
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  expect_taken 60
  /* THRESH = 6: level 6 is not above it; THRESH = 5 lets it through */
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(6)
  irq_set 2
  expect_blocked_then_taken 70
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(5)
  expect_taken 80
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  /* IE = 0 */
  irq_wr OD_IRQ_IE(0), 0
  irq_set 2
  expect_blocked_then_taken 90
  irq_wr OD_IRQ_IE(0), 4
  expect_taken 100
  /* MIE cleared and set again with the source pending all along, twice in a row */
  csrci mstatus, OD_MSTATUS_MIE
  irq_set 2
  settle
  csrsi mstatus, OD_MSTATUS_MIE
  csrci mstatus, OD_MSTATUS_MIE
  settle
  csrsi mstatus, OD_MSTATUS_MIE
  expect_taken 110
  pass
