/* An interrupt entry at each of the 16 priority levels (interrupt controller and trap unit
 * chapter: every level 0 to 15 is usable, level 0 interrupts thread code): edge sources 0 to
 * 15, source s at priority s, are set one at a time from thread code with IC_IPSET; each is
 * entered from thread mode through its vector table word and returns before the next is set.
 * The reference model decides every entry and its level; the log must hold, in order,
 * ENTER s and EXIT s for s = 0 .. 15. */
#include "od_irq_test.h"

#define NSRC 16

  irq_log_data (2 * NSRC)

  .text
  .balign 512
  irq_vectors vtab, NSRC

irq_exception:
  fail 90

irq_action:
  ret

/* Sets source s and waits until its exit is logged (record 2 s + 1). */
.macro enter_level s
  irq_set \s
  la t0, irq_log_ptr
  la t1, irq_log_buf + 8 * (2 * (\s) + 2)
  li t2, 200
1:
  lw t3, 0(t0)
  beq t3, t1, 2f
  addi t2, t2, -1
  bnez t2, 1b
  fail (100 + \s)
2:
.endm

TEST_BEGIN
  irq_log_reset
  .set s, 0
  .rept NSRC
  irq_edge s, s
  .set s, s + 1
  .endr
  irq_on vtab
  .set s, 0
  .rept NSRC
  enter_level s
  .set s, s + 1
  .endr
  csrci mstatus, OD_MSTATUS_MIE
  check_log_len (2 * NSRC), 1
  .set s, 0
  .rept NSRC
  check_log (2 * s), (LOG_ENTER | s), (10 + s)
  check_log (2 * s + 1), (LOG_EXIT | s), (40 + s)
  .set s, s + 1
  .endr
  pass
