/* Interrupts inside hardware loops (DSP-extension chapter, "interrupt inside the body"; the
 * shadow-stack chapter): the loop registers are pushed on the shadow stack, both loops are
 * inactive in the handler, and the return restores them. The thread runs two nested loops
 * whose inner body holds a branch that changes direction in every iteration (a mispredict in
 * the body), right after a loop that streams a long body through the loop buffer, so the
 * inner body's lines are refilled while it runs. Source 1 is set with morphing, so that its
 * request comes 1 + k cycles later (its priority is above the threshold only once raised),
 * and the entry is swept over the loops (k = 0..79); the sweep must enter at least once right
 * before the inner body's last instruction (which depends on the one before it, so the two
 * never retire together) and once right after it with a back edge (mepc = LPSTART0 with
 * iterations left, read from the frame through SHWDATA). Handler 1 checks that every loop
 * register reads 0 and runs a loop with no save prologue, preempted at or inside it by source
 * 3, whose handler runs nested loops and is preempted by source 4 (on sensor-hub the stack is
 * full: the thread's frame is spilled, and refilled at the return of handler 1); handler 1
 * then runs nested loops, leaves loop 0 active by a branch out of the body and sets source 2,
 * tail-chained at its MRET, whose handler must find the loops inactive again. The thread's
 * loops complete with their counts and results; the model checks every instruction. */
#include "od_irq_test.h"
#include "od_hwloop_asm.h"

#define X_T2 7
#define X_S0 8
#define X_S1 9
#define X_T3 28

  irq_log_data 64
  OD_SHADOW_SPILL_DATA spill_area, 4

  .pushsection .bss
  .balign 4
lp_seen:
  .space 12
  .popsection

  .text
  irq_vectors vtab, 5

  .option push
  .option norvc
  OD_SHADOW_SPILL_HANDLER irq_exception
  .option pop

/* Fails with code + 0..5 unless every loop register reads 0. Uses t1, t6. */
.macro check_loops_off code
  csrr t1, OD_CSR_LPCOUNT0
  check t1, 0, \code
  csrr t1, OD_CSR_LPCOUNT1
  check t1, 0, \code + 1
  csrr t1, OD_CSR_LPSTART0
  check t1, 0, \code + 2
  csrr t1, OD_CSR_LPEND0
  check t1, 0, \code + 3
  csrr t1, OD_CSR_LPSTART1
  check t1, 0, \code + 4
  csrr t1, OD_CSR_LPEND1
  check t1, 0, \code + 5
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
  ret

act1:
  check_loops_off 30
  /* the thread's inner loop as the oldest frame holds it (words 3, 4, 5) */
  la t2, lp_seen
  li t1, 3
  csrw OD_CSR_SHWSEL, t1
  csrr t1, OD_CSR_SHWDATA
  sw t1, 0(t2)
  li t1, 4
  csrw OD_CSR_SHWSEL, t1
  csrr t1, OD_CSR_SHWDATA
  sw t1, 4(t2)
  li t1, 5
  csrw OD_CSR_SHWSEL, t1
  csrr t1, OD_CSR_SHWDATA
  sw t1, 8(t2)
  /* source 3 preempts at or inside this loop; the loop must still run 12 times */
  li t2, 12
  li a3, 0
  li a4, 0
  irq_set 3
  lp_setup 0, X_T2, 1f
  addi a3, a3, 2
  andi t3, a3, 2
  beqz t3, 2f
  addi a4, a4, 1
2:
  nop
1:
  addi a3, a3, 1
  check a3, 36, 40
  check a4, 6, 41
  /* nested loops of the handler */
  li t2, 2
  li t3, 3
  li a5, 0
  lp_setup 1, X_T2, 3f
  lp_setup 0, X_T3, 4f
  addi a5, a5, 1
4:
  nop
3:
  nop
  check a5, 6, 42
  /* leave loop 0 active (count 8) before the return */
  li t2, 9
  li a5, 0
  lp_setup 0, X_T2, 5f
  addi a5, a5, 1
  li t3, 2
  beq a5, t3, 6f
5:
  nop
  fail 43
6:
  csrr t3, OD_CSR_LPCOUNT0
  check t3, 8, 44
  /* priority 3: waits for the MRET, then is tail-chained */
  irq_set 2
  ret

act2:
  check_loops_off 50
  li t2, 5
  li a5, 0
  lp_setup 0, X_T2, 1f
  nop
1:
  addi a5, a5, 1
  check a5, 5, 56
  ret

act3:
  check_loops_off 60
  /* source 4 (priority 12) preempts at or inside these loops: on sensor-hub the stack is full
   * and the thread's frame is spilled, then refilled at the return of handler 1 */
  irq_set 4
  li t2, 4
  li t3, 2
  li a5, 0
  lp_setup 1, X_T2, 1f
  lp_setup 0, X_T3, 2f
  addi a5, a5, 1
2:
  addi a5, a5, 2
1:
  nop
  check a5, 24, 66
  ret

act4:
  check_loops_off 70
  li t2, 3
  li a5, 0
  lp_setup 0, X_T2, 1f
  addi a5, a5, 4
1:
  addi a5, a5, 1
  check a5, 15, 76
  ret

TEST_BEGIN
  OD_SHADOW_SPILL_INIT spill_area
  irq_edge 1, 5
  irq_edge 2, 3
  irq_edge 3, 9
  irq_edge 4, 12
  irq_on vtab
  irq_wr OD_IRQ_CTRL, (OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(1))
  li s8, 0
  li s9, 0
  li s11, 0
sweep:
  irq_log_reset
  /* a body of 50 lines, filled into the loop buffer: the thread's loop lines are evicted */
  li t0, 1
  .option push
  .option norvc
  lp_setup 0, 5, evict_last
  .rept 99
  nop
  .endr
evict_last:
  nop
  .option pop
  li s2, 0
  li s3, 0
  li s4, 0
  li s6, 0
  li s7, 0
  li s5, 0
  li s0, 5
  li s1, 3
  /* source 1 is requested 1 + k cycles after it becomes pending: its priority 1 is not above
   * the threshold until morphing raises it to 5 */
  addi t1, s11, 1
  slli t1, t1, 16
  li t2, (OD_IRQ_CFG_PRIO(1) | OD_IRQ_CFG_MLIMIT(5) | OD_IRQ_CFG_MSTEP(4) | OD_IRQ_CFG_MEN)
  or t1, t1, t2
  irq_wr_reg OD_IRQ_SRC_CFG(1), t1
  irq_set 1
  lp_setup 1, X_S1, outer_last
  lp_setup 0, X_S0, inner_last
inner_start:
  xor s5, s5, s6
  addi s2, s2, 1
  andi t0, s2, 1
  beqz t0, 1f
  addi s3, s3, 1
1:
  add s4, s4, s2
inner_last:
  add s6, s6, s4
outer_last:
  addi s7, s7, 1
  check s2, 15, 1
  check s3, 8, 2
  check s4, 120, 3
  check s6, 680, 4
  check s7, 3, 5
  csrr t1, OD_CSR_LPCOUNT0
  check t1, 0, 6
  csrr t1, OD_CSR_LPCOUNT1
  check t1, 0, 7
  check_log 0, (LOG_ENTER | 1), 10
  check_log 1, (LOG_ENTER | 3), 11
  check_log 2, (LOG_ENTER | 4), 12
  check_log 3, (LOG_EXIT | 4), 13
  check_log 4, (LOG_EXIT | 3), 14
  check_log 5, (LOG_EXIT | 1), 15
  check_log 6, (LOG_ENTER | 2), 16
  check_log 7, (LOG_EXIT | 2), 17
  check_log_len 8, 18
  /* every frame popped, none left spilled (all fields but the capacity are 0) */
  csrr t1, OD_CSR_SHSTAT
  andi t1, t1, ~(0xf << OD_SHSTAT_CAPACITY_SHIFT)
  check t1, 0, 19
  /* where the interrupted thread was: mepc of the first entry and the frame's loop 0 */
  la t2, lp_seen
  lw t3, 8(t2)
  beqz t3, 8f
  lw t1, 0(t2)
  la t4, inner_start
  check_eq t1, t4, 22
  lw t1, 4(t2)
  la t4, inner_last
  check_eq t1, t4, 23
  la t0, irq_log_buf
  lw t0, 4(t0)
  la t1, inner_last
  bne t0, t1, 7f
  addi s8, s8, 1
7:
  /* after a back edge: mepc = LPSTART0 with 1..4 iterations left */
  la t1, inner_start
  bne t0, t1, 8f
  li t1, 5
  bgeu t3, t1, 8f
  addi s9, s9, 1
8:
  addi s11, s11, 1
  li t0, 80
  bltu s11, t0, sweep
  /* the sweep entered before the last instruction and after its back edge */
  beqz s8, 9f
  beqz s9, 10f
  pass
9:
  fail 20
10:
  fail 21
