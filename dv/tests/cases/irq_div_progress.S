/* Forward progress of a cancelled divide (trap unit page, forward progress): source 2 has
 * priority 3 under a threshold of 3 and morphs up by 1 every 8 waiting cycles, so it is
 * requested 8 cycles after it becomes pending and idle. Its handler sets it pending again
 * before its MRET, up to 40 entries: no request is present at the MRET (no tail-chain), the
 * frame is popped, and the next request follows the return by about 11 cycles, less than a
 * divide takes. A DIV, then an FDIV.S, issued right after the first set must retire after
 * at most two entries: after a return the instruction at mepc retires before the next
 * entry. Without that rule each entry cancels the divide again and it completes only after
 * the last entry. */
#include "od_irq_test.h"

  irq_log_data 2

  .section .bss
  .balign 4
entries:
  .space 4

  .text
  irq_vectors vtab, 4

irq_exception:
  fail 99

irq_action:
  la t1, entries
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  li t1, 40
  bge t2, t1, 1f
  irq_set 2
1:
  /* the log holds two records: start it again at every entry */
  la t1, irq_log_ptr
  la t2, irq_log_buf
  sw t2, 0(t1)
  ret

TEST_BEGIN
  irq_edge 2, 3
  irq_log_reset
  irq_on vtab
  irq_wr OD_IRQ_SRC_CFG(2), (OD_IRQ_CFG_PRIO(3) | OD_IRQ_CFG_MLIMIT(8) | OD_IRQ_CFG_MSTEP(1) | \
                            OD_IRQ_CFG_MEN | OD_IRQ_CFG_MPERIOD(8))
  irq_wr OD_IRQ_CTRL, (OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(3))
  li a1, 1000003
  li a2, 7
  irq_set 2
  div a0, a1, a2
  la t1, entries
  lw s0, 0(t1)
  check a0, 142857, 1
  li t1, 3
  blt s0, t1, 1f
  fail 2
1:
  /* wait for the train to end, then the same with FDIV.S */
3:
  la t1, entries
  lw t2, 0(t1)
  li t3, 40
  blt t2, t3, 3b
  la t1, entries
  sw zero, 0(t1)
  li t0, 0x40400000        /* 3.0 */
  fmv.w.x f1, t0
  li t0, 0x40e00000        /* 7.0 */
  fmv.w.x f2, t0
  irq_set 2
  fdiv.s f3, f2, f1
  la t1, entries
  lw s0, 0(t1)
  li t1, 3
  blt s0, t1, 2f
  fail 3
2:
  pass
