/* Shadow-stack overflow, software spill and refill, and overflow while morphing raises a
 * pending source. Source i (1..6) has priority i; handlers 1, 2, 3 each set the next source,
 * which preempts at once, so the nesting passes the stack's capacity (4, or 2 on
 * sensor-hub): each further entry raises EXC_SHADOW_OVERFLOW, whose handler (the library's
 * spill handler) moves the oldest frame to memory; the interrupt is then taken. Handler 4
 * sets source 9 (priority 1, raised by morphing to 7 after 40 cycles of waiting) and then
 * source 5, which overflows: while the spill handler runs (MIE = 0) morphing raises 9 above
 * 5, so 9 is taken first; at its MRET, 5 is tail-chained; 5 sets 6 (overflow again). The
 * returns pop the frames and, once the stack is empty, each interrupt return traps to the
 * refill handler, which inserts the newest spilled frame. Each handler writes a0 and the
 * flags with its own number and checks them after its nested handlers returned; the thread
 * checks its own. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

#define X_A3 13
#define X_S5 21

  irq_log_data 32
  OD_SHADOW_SPILL_DATA spill_area, 8

  .text
  irq_vectors vtab, 10

  .option push
  .option norvc
  OD_SHADOW_SPILL_HANDLER irq_exception
  .option pop

/* a0 and the flags = n */
.macro mark n
  li a3, \n
  acc_wlo 0, X_A3
  csrw OD_CSR_DSPFLAGS, a3
.endm
/* the flags and a0 still n (code 50 + n) */
.macro check_mark n
  csrr a4, OD_CSR_DSPFLAGS
  check a4, \n, 50 + \n
  acc_ext 14, 0, 0
  check a4, \n, 60 + \n
.endm

irq_action:
  li t1, 1
  beq a0, t1, act1
  li t1, 2
  beq a0, t1, act2
  li t1, 3
  beq a0, t1, act3
  li t1, 4
  beq a0, t1, act4
  li t1, 5
  beq a0, t1, act5
  mark 0x0ee
  ret
act1:
  mark 1
  irq_set 2
  .rept 10
  nop
  .endr
  check_mark 1
  ret
act2:
  mark 2
  irq_set 3
  .rept 10
  nop
  .endr
  check_mark 2
  ret
act3:
  mark 3
  irq_set 4
  .rept 10
  nop
  .endr
  check_mark 3
  ret
act4:
  mark 4
  irq_wr OD_IRQ_SRC_CFG(9), (OD_IRQ_CFG_PRIO(1) | OD_IRQ_CFG_MLIMIT(7) | OD_IRQ_CFG_MSTEP(6) | \
                            OD_IRQ_CFG_MEN | OD_IRQ_CFG_MPERIOD(40))
  irq_set 9
  irq_set 5
  .rept 400
  nop
  .endr
  check_mark 4
  ret
act5:
  mark 5
  irq_set 6
  .rept 10
  nop
  .endr
  check_mark 5
  ret

TEST_BEGIN
  OD_SHADOW_SPILL_INIT spill_area
  irq_edge 1, 1
  irq_edge 2, 2
  irq_edge 3, 3
  irq_edge 4, 4
  irq_edge 5, 5
  irq_edge 6, 6
  irq_edge 9, 1
  irq_log_reset
  mark 0x77
  irq_on vtab
  irq_set 1
  .rept 100
  nop
  .endr
  check_mark 0x77
  check_log 0, (LOG_ENTER | 1), 1
  check_log 1, (LOG_ENTER | 2), 2
  check_log 2, (LOG_ENTER | 3), 3
  check_log 3, (LOG_ENTER | 4), 4
  check_log 4, (LOG_ENTER | 9), 5
  check_log 5, (LOG_EXIT | 9), 6
  check_log 6, (LOG_ENTER | 5), 7
  check_log 7, (LOG_ENTER | 6), 8
  check_log 8, (LOG_EXIT | 6), 9
  check_log 9, (LOG_EXIT | 5), 10
  check_log 10, (LOG_EXIT | 4), 11
  check_log 11, (LOG_EXIT | 3), 12
  check_log 12, (LOG_EXIT | 2), 13
  check_log 13, (LOG_EXIT | 1), 14
  check_log_len 14, 15
  /* empty, nothing spilled, no overflow in progress */
  csrr s5, OD_CSR_SHSTAT
  li t1, ~(0xf << OD_SHSTAT_CAPACITY_SHIFT)
  and s5, s5, t1
  check s5, 0, 16
  pass
