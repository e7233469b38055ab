/* od_hwloop_asm.h: assembly macros of the hardware-loop and loop-buffer instructions for the
 * directed tests (custom-3, DSP-extension chapter of the specification).
 *
 * lp_setup idx, rs1, last[, p]: LP.SETUP of loop idx (0 inner, 1 outer) with the count in the
 * GPR numbered rs1 and the body from the next instruction to the instruction at label last
 * (n = (last - pc) / 2 halfwords, 2..255). Written as a data word so that the end offset can
 * be a label difference; the programs are assembled without linker relaxation.
 * lp_setup_n idx, rs1, n[, p]: the same with n given directly (for illegal set-ups).
 * lb_lock, lb_unlock: LB.LOCK (lock-on-fill on) and LB.UNLOCK (off, every line unlocked).
 * Register operands are register numbers (a0 = 10, a1 = 11, t0 = 5).
 */
#ifndef OD_HWLOOP_ASM_H
#define OD_HWLOOP_ASM_H

#include "od_test.h"

  .option norelax

.macro lp_setup_n idx, rs1, n, p=0
  .4byte ((((\p) & 15) << 28) | (((\n) & 255) << 20) | (((\rs1) & 31) << 15) | (6 << 12) | \
          (((\idx) & 1) << 7) | 0x7B)
.endm

.macro lp_setup idx, rs1, last, p=0
  .4byte ((((\p) & 15) << 28) | (((((\last) - .) >> 1) & 255) << 20) | \
          (((\rs1) & 31) << 15) | (6 << 12) | (((\idx) & 1) << 7) | 0x7B)
.endm

.macro lb_lock
  .4byte ((0 << 25) | (7 << 12) | 0x7B)
.endm

.macro lb_unlock
  .4byte ((1 << 25) | (7 << 12) | 0x7B)
.endm

#endif
