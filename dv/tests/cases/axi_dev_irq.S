/* An interrupt while a device load is outstanding does not repeat the load (programmer's
 * model, "Memory attributes": an issued access is never abandoned or repeated; timing
 * chapter, "Accesses outside the TCMs": the entry waits for it). Run with the device window's
 * read response delayed (+axi_dev_latency=N) and +axi_counts.
 *   Part 1: source 0 is set pending through IPSET, followed after k = 0..7 instructions by a
 *   device load of D0, so that the interrupt arrives while the load waits for its R response
 *   or while it is still in E1 or E2: 8 loads, 8 entries of source 0.
 *   Part 2: a loop of R2 device loads of D1 while the interrupt agent pulses edge source 1 at
 *   random (irq_agent_cfg); at least one entry must fall in the loop.
 * Checks: the loaded values (the model), the handler log, and the AXI memory agent's counts
 * (table axi_counts): D0 8 reads, D1 R2 reads, one write each. */
#include "od_irq_test.h"

/* Device window of the testbench's AXI memory agent. */
#define DEV 0xA0000000
#define R2 48

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 2
  .word DEV + 0, 8, 1
  .word DEV + 8, R2, 1
  .globl irq_agent_cfg
irq_agent_cfg:
  .word 0x2                  /* edge source 1 */
  .word 0
  .word 0x1234abcd           /* seed */
  .word 80                   /* events */
irq_counts:
  .word 0, 0

  irq_log_data 8

  .text
  .balign 64
  irq_vectors vtab, 2

/* a0 = source: counts the entries per source */
irq_action:
  la t1, irq_counts
  slli t2, a0, 2
  add t1, t1, t2
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  irq_log_reset
  ret

irq_exception:
  fail 90

/* IPSET of source 0, k ALU instructions, the device load */
.macro set_then_load k
  irq_set 0
  .rept \k
  addi t4, t4, 1
  .endr
  lw a1, 0(s0)
  add s2, s2, a1
.endm

TEST_BEGIN
  li s0, DEV
  li s2, 0
  li t0, 0x01010101
  sw t0, 0(s0)
  li t0, 0x00000101
  sw t0, 8(s0)
  irq_log_reset
  irq_edge 0, 2
  irq_on vtab

  /* Part 1 */
  set_then_load 0
  set_then_load 1
  set_then_load 2
  set_then_load 3
  set_then_load 4
  set_then_load 5
  set_then_load 6
  set_then_load 7
  li t0, 8 * 0x01010101
  check_eq s2, t0, 1
  la t1, irq_counts
  lw t0, 0(t1)
  check t0, 8, 2

  /* Part 2 */
  irq_edge 1, 3
  la t1, irq_counts
  lw s5, 4(t1)
  li s3, 0
  li s4, R2
1:
  lw a2, 8(s0)
  add s3, s3, a2
  addi s4, s4, -1
  bnez s4, 1b
  la t1, irq_counts
  lw t0, 4(t1)
  sub t0, t0, s5
  beqz t0, 2f
  check s3, R2 * 0x101, 3
  csrci mstatus, OD_MSTATUS_MIE
  pass
2:
  fail 4
