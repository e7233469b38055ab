/* Timing: back-to-back loads from the core-local peripheral region (the interrupt
 * controller's registers) cost 3 cycles each (timing chapter, "Accesses outside the DTCMs": a
 * peripheral load requests in E2, its data enters the W register in its first W cycle and it
 * retires in the next; E1 stalls from the load's E2 cycle until then). Block: one LW of
 * SRC_CFG(3) of the controller; N blocks cost 3 * N cycles. The loaded value (the
 * configuration written before) is checked by the program, since the reference model takes
 * the design's value of peripheral loads. */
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
  check s0, 3 * N, 3
  .option pop
  pass
