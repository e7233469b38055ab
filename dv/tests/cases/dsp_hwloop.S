/* Hardware loops and loop-buffer control: LP.SETUP of the inner and the outer loop, the
 * loop CSRs, LB.LOCK, LB.UNLOCK and LBCTL. The loop count of each body is checked by hand;
 * the scoreboard compares every instruction with the reference model. */
#include "od_test.h"
#include "od_dsp_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  li a0, 0
  li a1, 5
  /* LP.SETUP loop 0, count a1, body of two instructions: end offset n = 4 halfwords */
  .insn 4, ((4 << 20) | (11 << 15) | (6 << 12) | (0 << 7) | 0x7B)
  addi a0, a0, 1
  addi a0, a0, 2
  check a0, 15, 1
  csrr a2, OD_CSR_LPCOUNT0
  check a2, 0, 2
  li t0, 1
  csrw OD_CSR_LBCTL, t0
  csrr a2, OD_CSR_LBCTL
  check a2, 0x00010001, 3    /* LOCK, and LOCKED = 1: the reading instruction's line */
  od_xr 0x7B, 7, 1, 0, 0, 0  /* LB.UNLOCK */
  csrr a2, OD_CSR_LBCTL
  check a2, 0, 4
  od_xr 0x7B, 7, 0, 0, 0, 0  /* LB.LOCK */
  csrr a2, OD_CSR_LBCTL
  check a2, 0x00010001, 5
  od_xr 0x7B, 7, 1, 0, 0, 0
  .option pop
  pass
