/* WFI (trap unit page, sleep): with mstatus.MIE = 0 and an edge source set pending just
 * before it, WFI waits in W until the source is pending, then retires and execution
 * continues after it with no entry; with the source already pending it retires at once.
 * With MIE = 1, the entry is taken with the WFI in W: the handler's mepc is the pc after the
 * WFI. The handler logs its entries. */
#include "od_irq_test.h"

  irq_log_data 8

  .text
  irq_vectors vtab, 8

irq_exception:
  fail 99

irq_action:
  ret

TEST_BEGIN
  irq_edge 2, 3
  irq_log_reset
  irq_on vtab
  csrci mstatus, OD_MSTATUS_MIE
  /* pending and masked: WFI sleeps until the set takes effect, then falls through */
  irq_set 2
  wfi
  check_log_len 0, 1
  /* still pending: WFI retires at once */
  wfi
  nop
  wfi
  check_log_len 0, 2
  /* enabled: the entry follows the WFI */
  csrsi mstatus, OD_MSTATUS_MIE
  .rept 20
  nop
  .endr
  check_log 0, (LOG_ENTER | 2), 3
  check_log_len 2, 4
  irq_log_reset
  csrci mstatus, OD_MSTATUS_MIE
  irq_set 2
  csrsi mstatus, OD_MSTATUS_MIE
  wfi
wfi_next:
  .rept 20
  nop
  .endr
  check_log 0, (LOG_ENTER | 2), 5
  check_log_len 2, 6
  la t0, irq_log_buf
  lw t1, 4(t0)
  la t2, wfi_next
  check_eq t1, t2, 7
  pass
