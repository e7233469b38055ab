/* Return-stack repair after a mispredicted early return (fetch page: the return stack's
 * speculative state is restored to the resolved state on every redirect; timing chapter: a
 * return predicted by the return stack costs no mispredict). main calls f, f calls g, g
 * returns early when a0 != 0. g's branch to its late path waits in D for a DIV, so fetch
 * runs ahead on the predicted path: the early RET (a speculative pop of f's return address),
 * then at that address f's call of h (a speculative push over the popped entry) and h. The
 * branch resolves taken (a0 = 0): one mispredict. g's late RET must then be predicted from
 * the repaired stack (f's return address), and f's own RET too. f is called seven times from
 * one call site: once with the late path (a0 = 2), five times with the early return (the
 * bimodal counter then predicts not taken), then the measured call. Event counter 3 counts
 * mispredicts (OD_HPM_MISPREDICT, redirects from E1) of each call: 0 in the last trained
 * call (code 2), exactly 1 in the measured one (code 3). The eight taken branches and jumps
 * of a call sit two in each set of the sensor-hub BTB (4 sets of 2 ways), so every one stays
 * trained; the return stack holds two levels there, which the chain needs (f's and g's return
 * addresses). Results: the calls of h counted in s4, the late path in s5 (codes 4, 5). */
#include "od_hwloop_asm.h"

  .option norvc
  .option norelax

  .data
  .balign 4
args:
  .word 2, 1, 1, 1, 1, 1, 0
results:
  .space 7 * 4

  .text
  .balign 32
f:
  mv s6, ra
  jal ra, g                  /* BTB set 0 of the sensor-hub BTB (4 sets of 2 ways) */
f_ret:
  jal ra, h                  /* set 1 */
  mv ra, s6
  ret                        /* set 2 */

  .balign 32
g:
  div t2, a5, a6
  add t2, t2, a0
  bnez t2, g_late            /* set 1 */
  nop
  ret                        /* set 2: the early return, the predicted path */
g_late:
  addi s5, s5, 1
  ret                        /* set 3 */

  .balign 32
h:
  addi s4, s4, 1
  ret                        /* set 0 */

/* Seven calls of f from one call site in a hardware loop (its back edge uses no BTB entry):
 * argument args[i], mispredicts of the call in results[i]. */
  .balign 32
run_all:
  mv s7, ra
  la s10, args
  la s11, results
  li t3, 7
  .rept 4
  nop                        /* the call of f at offset 24 of its 32 bytes: set 3 */
  .endr
  lp_setup 0, 28, 1f
  lw a1, 0(s10)
  csrw OD_CSR_MHPMCOUNTER3, zero
  mv a0, a1
  jal ra, f                  /* set 3 */
  csrr a0, OD_CSR_MHPMCOUNTER3
  sw a0, 0(s11)
  addi s10, s10, 4
1:
  addi s11, s11, 4
  mv ra, s7
  ret

TEST_BEGIN
  li t0, OD_HPM_MISPREDICT
  csrw OD_CSR_MHPMEVENT3, t0
  csrw mcountinhibit, zero
  li s4, 0
  li s5, 0
  /* g's branch: t2 = a5 / a6 + a0 = a0 - 1: taken unless a0 = 1 */
  li a5, -7
  li a6, 7
  call run_all
  la s10, results
  lw a0, 20(s10)             /* the sixth call: early return, trained */
  check a0, 0, 2
  lw a0, 24(s10)             /* the seventh: the early return is the wrong path */
  check a0, 1, 3
  check s4, 7, 4
  check s5, 2, 5
  pass
