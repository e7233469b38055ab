/* Timing: back-to-back loads from the core-local peripheral region (the interrupt
 * controller's registers) cost 7 cycles each (timing chapter, "Accesses outside the TCMs":
 * a peripheral load is performed at W, read in its W cycle t and retired in t + 1, the
 * younger instructions are flushed and fetch restarts when the access completes, so the
 * next instruction is in E1 at t + 5). Block: one LW of SRC_CFG(3) of the controller; N
 * blocks cost 7 * N cycles. The loaded value (the configuration written before) is checked
 * by the program, since the reference model takes the design's value of peripheral loads. */
#include "od_timing.h"
#include "od_irq.h"

#define N 8
#define CFG_VALUE 0x00350045

.macro body_periph_load
  lw a1, 0(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(3)
  li a2, CFG_VALUE
  sw a2, 0(s2)
  lw a1, 0(s2)
  check_eq a1, a2, 1
  li a1, 0
  time_block s0, body_periph_load, N
  check_eq a1, a2, 2
  check s0, 7 * N, 3
  .option pop
  pass
