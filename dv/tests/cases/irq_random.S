/* Random interrupts from the interrupt agent (irq_agent_cfg: edge sources 0..3, level
 * sources 4..6, a fixed seed) over a DSP workload in a hardware loop: MACs, accumulator
 * extraction, compares and predicated instructions, divides, stores and loads, and a branch
 * that mispredicts inside the body, so that entries fall on every body instruction, the
 * last one included, while the loop buffer refills. Every handler clobbers the
 * accumulators, the flags and DSPSTAT without saving them; priorities differ, so handlers
 * preempt each other and the nesting passes the shadow stack's capacity (spill handler).
 * The workload runs once with interrupts off and once with them on: the results must agree.
 * The model checks every instruction, interrupt entry and return. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

#define X_A3 13
#define X_S2 18
#define X_S3 19
#define X_S4 20

  .data
  .balign 4
  .globl irq_agent_cfg
irq_agent_cfg:
  .word 0x0000000f  /* edge sources */
  .word 0x00000070  /* level sources */
  .word 0x2545f491  /* seed */
  .word 60          /* events */

  irq_log_data 4
  OD_SHADOW_SPILL_DATA spill_area, 16

  .pushsection .bss
  .balign 4
counts:
  .space 4 * 8
work_mem:
  .space 16
  .popsection

  .text
  irq_vectors vtab, 8

  .option push
  .option norvc
  OD_SHADOW_SPILL_HANDLER irq_exception
  .option pop

irq_action:
  la t1, counts
  slli t2, a0, 2
  add t1, t1, t2
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  li a3, -1
  acc_wlo 0, X_A3
  acc_wlo 1, X_A3
  acc_clr 2
  mac2_h 3, X_A3, X_A3
  csrw OD_CSR_DSPFLAGS, a0
  csrwi OD_CSR_DSPSTAT, 1
  /* the log is not kept: every handler resets it */
  irq_log_reset
  ret

/* Workload: 200 iterations; leaves the sum in s5, a0 and a1 in s6, s7, the flags in s8. */
workload:
  li s2, 0x00030007
  li s3, 0x0005fffb
  li s5, 0
  acc_clr 0
  acc_clr 1
  csrwi OD_CSR_DSPFLAGS, 0
  csrwi OD_CSR_DSPSTAT, 0
  la s11, work_mem
  li s9, 200
  lp_setup 0, 25, 9f
  mac2_h 0, X_S2, X_S3
  acc_ext X_S4, 0, 3
  add s5, s5, s4
  cmpi 2, 1, X_S4, 0
  acc_wlo 1, X_S2, 2
  mac2_h 1, X_S3, X_S3, 13
  sw s5, 0(s11)
  lw s6, 0(s11)
  xor s5, s5, s6
  add s5, s5, s9
  andi s6, s9, 15
  bnez s6, 2f
  li s6, 13
  divu s6, s5, s6
  add s5, s5, s6
2:
  li s6, 0x1357
  add s2, s2, s6
9:
  addi s9, s9, -1
  acc_ext 22, 0, 0
  acc_ext 23, 1, 0
  csrr s8, OD_CSR_DSPFLAGS
  ret

TEST_BEGIN
  OD_SHADOW_SPILL_INIT spill_area
  irq_log_reset
  irq_edge 0, 2
  irq_edge 1, 4
  irq_edge 2, 6
  irq_edge 3, 9
  irq_wr OD_IRQ_SRC_CFG(4), 3
  irq_wr OD_IRQ_SRC_CFG(5), 7
  irq_wr OD_IRQ_SRC_CFG(6), 11
  irq_rd t4, OD_IRQ_IE(0)
  ori t4, t4, 0x70
  irq_wr_reg OD_IRQ_IE(0), t4
  mv s0, ra
  call workload
  mv a4, s5
  mv a5, s6
  mv s10, s7
  mv a2, s8
  irq_on vtab
  /* repeat until the agent's schedule is over (about 10 000 cycles) */
  li s1, 12
3:
  call workload
  check_eq s5, a4, 1
  check_eq s6, a5, 2
  check_eq s7, s10, 3
  check_eq s8, a2, 4
  addi s1, s1, -1
  bnez s1, 3b
  csrci mstatus, OD_MSTATUS_MIE
  /* some interrupts were taken */
  la t0, counts
  lw t1, 0(t0)
  lw t2, 16(t0)
  or t1, t1, t2
  beqz t1, 5f
  mv ra, s0
  pass
5:
  fail 5
