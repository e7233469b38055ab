/* An entry withdrawn by a re-vector is not a service (registers chapter, morphing): the
 * withdrawn source keeps its counter and effective priority and morphs on from them when it
 * waits again; only a done that does not withdraw the entry, a write of SRC_CFG or a cycle
 * neither waiting nor active restarts them with PRIO.
 *
 * Sources (od_irq_device, irq_dev_cfg): E = 26 (sensor-hub: 10), edge; L = 57 (sensor-hub: 9),
 * level, PRIO 12, whose pin the device raises again DELAY cycles after each clear by L's
 * handler (RERAISE times, then it stays low). A store to irq_dev_go raises both pins in one
 * cycle. L's handler (about 50 cycles: with 35, E's step to 13 would come within a few
 * cycles of L's second return, which would make part 1 depend on a cycle race) clears the
 * device and returns about 14 cycles later, so
 * at its MRET L's pin is low and E is tail-chained; L's pin then rises in E's entry window and
 * re-vectors the entry (E acknowledged and withdrawn; the model's withdrawn_entry count).
 *
 * Part 1, raise: SRC_CFG[E] = 0x0025_25D3 (PRIO 3, MLIMIT 13, MSTEP 5, raise, MEN, MPERIOD 37):
 * E reaches 8 after 37 counted cycles and 13 after 74, which beats L's level 12, so E
 * preempts L's handler. Bound from the go store's W cycle w: the pins rise and are
 * synchronized (c0) by w + 4, E is pending and counts from c0 + 1; it holds while an entry
 * of it is under way (a withdrawn entry ends within its entry window, fewer than the 12 cycles
 * of the entry bound; one withdrawal happens before E reaches 13: L's handler is shorter than
 * the 37 cycles between E's two steps); its level 13 is requested 2 cycles after the step
 * (the resolution), and its handler's first instruction is in D within 12 cycles of the step
 * (the entry bound from c0 = the step) and reads mcycle at W 3 cycles later. So E's handler
 * reads mcycle at most BOUND = 4 + 1 + 2 x 37 + 12 + 12 + 3 = 106 cycles after the mcycle
 * read just before the go store. With a restart at the withdrawal E needs 74 counted cycles
 * after it, is tail-chained at 8 again at each return of L and withdrawn again, and enters only
 * after L's re-raises end.
 * Part 2, raise, EFFPRIO: the same input with L's handler masked (mstatus.MIE cleared by its
 * first instruction), which reads EFFPRIO before its clear: in its first run E has waited
 * more than 37 and fewer than 74 counted cycles (8); in its second, more than 2 x 37 + 12
 * cycles after the go (the program checks this with mcycle), so E reads 13 (a restart at the
 * withdrawal gives 8). E is then tail-chained at 13 at L's second return, which L's re-raise
 * (12) cannot re-vector; E's own EFFPRIO reads 13 in its handler (held while active).
 * Part 3, lower: SRC_CFG[E] = 0x0025_353D (PRIO 13, MLIMIT 3, MSTEP 5, lower, MEN, MPERIOD
 * 37): a source that yields the longer it waits. Both pins rise with mstatus.MIE = 0; after
 * 120 cycles E is at 3 (two steps) and MIE is set: L (12) is entered. At each return of L, E
 * is tail-chained at 3 and withdrawn by L's re-raise. Its lowered level must persist: E stays
 * at 3 and is entered only after the last return of L, never inside L's handler (a restart
 * with PRIO at the withdrawal gives 13, which preempts L's handler at once). E's handler
 * checks ACTIVE[L] = 0, that L ran RERAISE + 1 times, and its own EFFPRIO of 3.
 * The reference model predicts every entry and every controller read. */
#include "od_irq_test.h"

  .option norvc
  .option norelax

#define MPERIOD 37
#define BOUND (4 + 1 + 2 * MPERIOD + 12 + 12 + 3)
#define RERAISE 6
#define DELAY 5
#define CFG_RAISE 0x002525D3
#define CFG_LOWER 0x0025353D
#define TIMEOUT 3000

  .data
  .balign 4
  .globl irq_dev_cfg
irq_dev_cfg:
  .word 0, 0, DELAY, RERAISE
  .globl irq_dev_go
irq_dev_go:
  .word 0
  .globl irq_dev_clr
irq_dev_clr:
  .word 0
/* set up by main: E, L, EFFPRIO word address and shift of E, ACTIVE word address and bit of L */
src_e:     .word 0
src_l:     .word 0
e_eff_addr: .word 0
e_eff_shift: .word 0
l_act_addr: .word 0
l_act_bit: .word 0
/* L's handler: runs, and its EFFPRIO reads of E and mcycle reads (first 8 runs) */
l_count:   .word 0
l_eff:     .space 32
l_cyc:     .space 32
/* E's handler: runs, mcycle, ACTIVE[L] bit, L's runs and E's EFFPRIO at its start */
e_count:   .word 0
e_cyc:     .word 0
e_lact:    .word 0
e_lcount:  .word 0
e_eff:     .word 0
go_cyc:    .word 0

  .text
  .balign 4
exc:
  fail 99

/* E's handler (hardware vectoring): s2..s6 only, so it may preempt L's handler. */
  .balign 4
h_e:
  csrr s2, mcycle
  la s3, e_cyc
  sw s2, 0(s3)
  la s3, l_act_addr
  lw s4, 0(s3)
  lw s4, 0(s4)
  lw s5, 4(s3)
  and s4, s4, s5
  la s3, e_lact
  sw s4, 0(s3)
  la s3, l_count
  lw s4, 0(s3)
  la s3, e_lcount
  sw s4, 0(s3)
  la s3, e_eff_addr
  lw s4, 0(s3)
  lw s4, 0(s4)
  lw s5, 4(s3)
  srl s4, s4, s5
  andi s4, s4, 0xf
  la s3, e_eff
  sw s4, 0(s3)
  la s3, e_count
  lw s4, 0(s3)
  addi s4, s4, 1
  sw s4, 0(s3)
  mret

/* L's handlers (a0..a5 only). Open: its run counted, a delay loop, an EFFPRIO read of E and
 * mcycle logged (first 8 runs), the device clear, about 14 cycles, MRET: about 50 cycles.
 * Masked (mstatus.MIE cleared by its first instruction): its run counted, a longer delay
 * loop, the EFFPRIO read and mcycle, the device clear, the log stores (about 14 cycles, so
 * the MRET comes as long after the clear as in the open one), MRET: the first read comes
 * when E has counted about 45 cycles and the first return when it has counted about 65, so
 * E is tail-chained at 8 and withdrawn there (at 74 it would be entered at 13). */
  .balign 4
h_l_open:
  la a0, l_count
  lw a1, 0(a0)
  addi a2, a1, 1
  sw a2, 0(a0)
  li a3, 3
1:
  addi a3, a3, -1
  bnez a3, 1b
  li a3, 8
  bgeu a1, a3, 2f
  slli a1, a1, 2
  la a0, e_eff_addr
  lw a3, 0(a0)
  lw a3, 0(a3)
  lw a4, 4(a0)
  srl a3, a3, a4
  andi a3, a3, 0xf
  la a0, l_eff
  add a0, a0, a1
  sw a3, 0(a0)
  csrr a3, mcycle
  la a0, l_cyc
  add a0, a0, a1
  sw a3, 0(a0)
2:
  la a0, irq_dev_clr
  sw zero, 0(a0)
  li a3, 3
3:
  addi a3, a3, -1
  bnez a3, 3b
  mret

  .balign 4
h_l_masked:
  csrci mstatus, OD_MSTATUS_MIE
  la a0, l_count
  lw a1, 0(a0)
  addi a2, a1, 1
  sw a2, 0(a0)
  li a3, 6
1:
  addi a3, a3, -1
  bnez a3, 1b
  la a0, e_eff_addr
  lw a3, 0(a0)
  lw a3, 0(a3)
  lw a4, 4(a0)
  srl a3, a3, a4
  andi a3, a3, 0xf
  csrr a5, mcycle
  la a0, irq_dev_clr
  sw zero, 0(a0)
  li a4, 8
  bgeu a1, a4, 2f
  slli a1, a1, 2
  la a0, l_eff
  add a0, a0, a1
  sw a3, 0(a0)
  la a0, l_cyc
  add a0, a0, a1
  sw a5, 0(a0)
  j 3f
2:
  li a3, 3
4:
  addi a3, a3, -1
  bnez a3, 4b
3:
  mret

/* SRC_VEC[src] = handler | HWV; src in a register; uses t0, t1. */
.macro set_vec src, handler
  la t0, \handler
  ori t0, t0, OD_IRQ_VEC_HWV
  slli t1, \src, 2
  li t2, OD_IRQ_BASE + OD_IRQ_SRC_VEC(0)
  add t1, t1, t2
  sw t0, 0(t1)
.endm

/* SRC_CFG[src] = value; uses t0, t1, t2. */
.macro set_cfg src, value
  li t0, \value
  slli t1, \src, 2
  li t2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(0)
  add t1, t1, t2
  sw t0, 0(t1)
.endm

/* Sets bit src of the banked register at offset base (word src >> 5); uses t0..t3. */
.macro set_bank src, base
  srli t0, \src, 5
  slli t0, t0, 2
  li t1, OD_IRQ_BASE + (\base)
  add t1, t1, t0
  lw t2, 0(t1)
  andi t3, \src, 31
  li t0, 1
  sll t0, t0, t3
  or t2, t2, t0
  sw t2, 0(t1)
.endm

/* Clears the logs, writes the device configuration and raises both pins; go_cyc = mcycle
 * just before the go store. */
.macro go
  la t0, l_count
  sw zero, 0(t0)
  la t0, e_count
  sw zero, 0(t0)
  la t0, e_cyc
  sw zero, 0(t0)
  la t0, irq_dev_cfg
  sw s8, 0(t0)
  sw s9, 4(t0)
  la t1, irq_dev_go
  csrr t2, mcycle
  sw t2, 0(t1)
  la t0, go_cyc
  sw t2, 0(t0)
.endm

/* Waits until E's handler ran once and L's handler RERAISE + 1 times, then 40 cycles; fails
 * with code after TIMEOUT cycles. */
.macro wait_done code
  la t3, go_cyc
  lw t3, 0(t3)
1:
  csrr t0, mcycle
  sub t0, t0, t3
  li t1, TIMEOUT
  bgeu t0, t1, 2f
  la t0, e_count
  lw t0, 0(t0)
  beqz t0, 1b
  la t0, l_count
  lw t0, 0(t0)
  li t1, RERAISE + 1
  bne t0, t1, 1b
  j 3f
2:
  fail \code
3:
  li t0, 20
4:
  addi t0, t0, -1
  bnez t0, 4b
.endm

TEST_BEGIN
  la t0, exc
  csrw mtvec, t0
  /* E and L of the configuration (IC_INFO[7:0]: 64 or 16 sources) */
  irq_rd t0, OD_IRQ_INFO
  andi t0, t0, 0xff
  li s8, 26
  li s9, 57
  li t1, 64
  beq t0, t1, 1f
  li s8, 10
  li s9, 9
1:
  la t0, src_e
  sw s8, 0(t0)
  sw s9, 4(t0)
  /* EFFPRIO word and shift of E, ACTIVE word and bit of L */
  srli t0, s8, 3
  slli t0, t0, 2
  li t1, OD_IRQ_BASE + OD_IRQ_EFFPRIO(0)
  add t1, t1, t0
  la t2, e_eff_addr
  sw t1, 0(t2)
  andi t0, s8, 7
  slli t0, t0, 2
  sw t0, 4(t2)
  srli t0, s9, 5
  slli t0, t0, 2
  li t1, OD_IRQ_BASE + OD_IRQ_ACTIVE(0)
  add t1, t1, t0
  la t2, l_act_addr
  sw t1, 0(t2)
  andi t0, s9, 31
  li t1, 1
  sll t1, t1, t0
  sw t1, 4(t2)
  /* E edge, L level, both enabled, hardware vectoring */
  set_bank s8, OD_IRQ_TRIG(0)
  set_bank s8, OD_IRQ_IE(0)
  set_bank s9, OD_IRQ_IE(0)
  set_cfg s9, 12
  set_vec s8, h_e
  set_vec s9, h_l_open
  irq_wr OD_IRQ_CTRL, OD_IRQ_CTRL_EN
  li t0, OD_MIE_MEIE
  csrs mie, t0
  csrsi mstatus, OD_MSTATUS_MIE

  /* Part 1: raise; E preempts L's handler within BOUND cycles */
  set_cfg s8, CFG_RAISE
  go
  wait_done 1
  la t0, e_cyc
  lw t0, 0(t0)
  la t1, go_cyc
  lw t1, 0(t1)
  sub t0, t0, t1
  li t1, BOUND + 1
  bltu t0, t1, 5f
  fail 2
5:
  la t0, e_lact
  lw t0, 0(t0)
  beqz t0, 6f                  /* E entered inside L's handler: ACTIVE[L] = 1 */
  j 7f
6:
  fail 3
7:
  la t0, e_eff
  lw t0, 0(t0)
  check t0, 13, 4

  /* Part 2: raise; L's handler masked; its second EFFPRIO read shows E at 13 */
  set_cfg s8, CFG_RAISE
  set_vec s9, h_l_masked
  go
  wait_done 11
  la t0, l_eff
  lw t1, 0(t0)
  check t1, 8, 12
  lw t1, 4(t0)
  check t1, 13, 13
  /* the second read came more than 2 x MPERIOD + 12 cycles after the go */
  la t0, l_cyc
  lw t1, 4(t0)
  la t0, go_cyc
  lw t0, 0(t0)
  sub t1, t1, t0
  li t0, 2 * MPERIOD + 12
  bgtu t1, t0, 8f
  fail 14
8:
  la t0, e_lcount
  lw t0, 0(t0)
  check t0, 2, 15
  la t0, e_eff
  lw t0, 0(t0)
  check t0, 13, 16

  /* Part 3: lower; the withdrawn source's lowered level persists */
  set_cfg s8, CFG_LOWER
  set_vec s9, h_l_open
  csrci mstatus, OD_MSTATUS_MIE
  go
  li t0, 60
9:
  addi t0, t0, -1
  bnez t0, 9b
  la t0, e_eff_addr
  lw t1, 0(t0)
  lw t1, 0(t1)
  lw t2, 4(t0)
  srl t1, t1, t2
  andi t1, t1, 0xf
  check t1, 3, 21
  csrsi mstatus, OD_MSTATUS_MIE
  wait_done 22
  la t0, e_lact
  lw t0, 0(t0)
  beqz t0, 10f
  fail 23
10:
  la t0, e_lcount
  lw t0, 0(t0)
  check t0, RERAISE + 1, 24
  la t0, e_eff
  lw t0, 0(t0)
  check t0, 3, 25
  pass
