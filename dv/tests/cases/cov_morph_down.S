/* Priority morphing down (interrupt controller page, "effective priority"): edge source 3
 * with PRIO 10, MLIMIT 6, MSTEP 1, MDIR = 1 (lower), MPERIOD 8, enabled and set pending
 * while mstatus.MIE = 0, so it waits and is never taken. Its effective priority
 * (IC_EFFPRIO[0] bits [15:12]) must read 10 before it is pending, fall by one every 8
 * cycles to exactly 6 after a wait of well over 4 * 8 cycles and stay there (at least
 * MLIMIT, never up), and read 10 again once its pending bit is cleared (not waiting). The
 * reference model predicts every read of the controller's registers. */
#include "od_irq_test.h"

#define SRC 3
#define EFF_SHIFT (4 * SRC)

.macro eff_prio rd
  irq_rd \rd, OD_IRQ_EFFPRIO(0)
  srli \rd, \rd, EFF_SHIFT
  andi \rd, \rd, 0xf
.endm

.macro wait_cycles n
  li t0, \n
1:
  addi t0, t0, -1
  bnez t0, 1b
.endm

TEST_BEGIN
  csrci mstatus, OD_MSTATUS_MIE
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  irq_edge SRC, 10
  irq_wr OD_IRQ_SRC_CFG(SRC), (OD_IRQ_CFG_PRIO(10) | OD_IRQ_CFG_MLIMIT(6) | \
                               OD_IRQ_CFG_MSTEP(1) | OD_IRQ_CFG_MDIR_LOWER | \
                               OD_IRQ_CFG_MEN | OD_IRQ_CFG_MPERIOD(8))
  eff_prio a1
  check a1, 10, 1
  irq_wr OD_IRQ_IPSET(0), (1 << SRC)
  wait_cycles 100
  eff_prio a1
  check a1, 6, 2
  wait_cycles 50
  eff_prio a1
  check a1, 6, 3
  irq_rd a2, OD_IRQ_IP(0)
  andi a2, a2, (1 << SRC)
  check a2, (1 << SRC), 4
  irq_wr OD_IRQ_IPCLR(0), (1 << SRC)
  eff_prio a1
  check a1, 10, 5
  pass
