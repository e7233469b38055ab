/* Timing: a store to the core-local peripheral region costs no stall (timing chapter,
 * "Accesses outside the TCMs": written in its W cycle when it commits; no flush, no stall).
 * Block: a SW of SRC_CFG(3) of the interrupt controller paired with an ADDI, then two more
 * independent ADDIs that pair: 2 cycles, so N blocks cost 2 * N cycles. Calibration: the same
 * block with the SW to the X DTCM (one store every 2 cycles: the store buffer never fills),
 * 2 * N cycles as well. The register's last value is read back and checked. */
#include "od_timing.h"
#include "od_irq.h"

#define N 8
#define CFG_VALUE 0x00350045

  .data
  .balign 8
buf:
  .word 0, 0

.macro body_periph_store
  sw a2, 0(s2)
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
.endm

.macro body_dtcm_store
  sw a2, 0(s3)
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(3)
  la s3, buf
  li a2, CFG_VALUE
  li a3, 0
  time_block s1, body_dtcm_store, N
  check s1, 2 * N, 1
  time_block s0, body_periph_store, N
  check s0, 2 * N, 2
  check a3, 6 * N, 3
  lw a1, 0(s2)
  check_eq a1, a2, 4
  .option pop
  pass
