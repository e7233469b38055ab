/* Event counters (programmer's model, "Event counters"): mhpmevent3..6 select
 * HPM_LOAD_USE (2), HPM_MISPREDICT (6), HPM_DIV_BUSY (9) and HPM_DUAL_RETIRE (14);
 * mhpmcounter7 selects HPM_DUAL_RETIRE too but stays inhibited in mcountinhibit and must keep
 * its written value. Each sequence runs with n and with 2n copies of its block, with counters
 * 3 to 6 cleared and enabled through mcountinhibit around the copies; the difference of the
 * two runs (the cost of n copies, the fixed cost of the wrapper cancelled) must be:
 *   load use (LW, then an ADDI of its result: one load-use stall, timing chapter): 2: n;
 *   mispredict (a distinct static taken branch, BTB miss): 6: n;
 *   divide (independent DIVs): 9: (OD_SPEC_OCC_DIV - 1) n (the occupancy in E1 of the timing
 *   chapter's table, "Instruction classes": the cycle it leaves and the others, in which it
 *   holds E1);
 *   ALU pair (two independent ADDIs in one fetch line): 14: n;
 * and 0 for the events each sequence does not have (dual retirement is not checked in the
 * load-use sequence: an ADDI pairs with the next block's LW). */
#include "od_timing.h"

#define N 8
#define CSR_MCOUNTINHIBIT 0x320
#define INHIBIT_ALL 0xf8           /* counters 3..7 */
#define INHIBIT_7 0x80

  .data
  .balign 8
word:
  .word 5, 0

  .text
.macro body_load_use
  lw a1, 0(s2)
  addi a2, a1, 1
.endm

.macro body_mispredict
  beq zero, zero, .Ltarget\@
  addi a6, a6, 1             /* skipped */
.Ltarget\@:
.endm

.macro body_div
  div a3, a4, a5
.endm

.macro body_alu_pair
  addi s8, s8, 1
  addi s9, s9, 1
.endm

/* One run of n copies: counters 3..6 cleared, counted over the copies, left in rd3..rd6. */
.macro hpm_run body, n, rd3, rd4, rd5, rd6
  li t0, INHIBIT_ALL
  csrw CSR_MCOUNTINHIBIT, t0
  csrw 0xb03, zero
  csrw 0xb04, zero
  csrw 0xb05, zero
  csrw 0xb06, zero
  li t0, INHIBIT_7
  li t1, INHIBIT_ALL
  .balign 8
  csrw CSR_MCOUNTINHIBIT, t0
  .rept \n
  \body
  .endr
  csrw CSR_MCOUNTINHIBIT, t1
  csrr \rd3, 0xb03
  csrr \rd4, 0xb04
  csrr \rd5, 0xb05
  csrr \rd6, 0xb06
.endm

/* a0..a3 = counts of 2n copies minus counts of n copies, counters 3..6. */
.macro hpm_diff body, n
  hpm_run \body, \n, s4, s5, s6, s7
  hpm_run \body, 2 * \n, a0, a1, a2, a3
  sub a0, a0, s4
  sub a1, a1, s5
  sub a2, a2, s6
  sub a3, a3, s7
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, word
  li a4, 1000
  li a5, 7
  li a6, 0
  li t0, INHIBIT_ALL
  csrw CSR_MCOUNTINHIBIT, t0
  li t0, 2
  csrw 0x323, t0
  li t0, 6
  csrw 0x324, t0
  li t0, 9
  csrw 0x325, t0
  li t0, 14
  csrw 0x326, t0
  csrw 0x327, t0
  li t0, 0x1234
  csrw 0xb07, t0
  csrr t0, 0x323
  check t0, 2, 1
  csrr t0, 0x326
  check t0, 14, 2

  hpm_diff body_load_use, N
  check a0, N, 10
  check a1, 0, 11
  check a2, 0, 12

  hpm_diff body_mispredict, N
  check a0, 0, 20
  check a1, N, 21
  check a2, 0, 22
  check a3, 0, 23
  check a6, 0, 24

  hpm_diff body_div, N
  check a0, 0, 30
  check a1, 0, 31
  check a2, (OD_SPEC_OCC_DIV - 1) * N, 32
  check a3, 0, 33

  hpm_diff body_alu_pair, N
  check a0, 0, 40
  check a1, 0, 41
  check a2, 0, 42
  check a3, N, 43

  csrr t0, 0xb07
  check t0, 0x1234, 50
  csrr t0, 0xb87
  check t0, 0, 51
  .option pop
  pass
