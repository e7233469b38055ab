/* Interrupt entry at most 12 cycles after the synchronized request at every cycle after a
 * return to a frame whose entry cancelled a divide (requirement: entry at most 12 cycles in
 * the worst case over an in-flight divide, a MAC in E2, a loop end and a store-buffer drain;
 * timing chapter, interrupt entry; integer pipes and FPU pages: a cancelled DIV, FDIV.S or
 * FSQRT.S is replayed). Every request goes through the pins and the input synchronizer
 * (od_irq_latency_meter: a store to irq_lat_go raises irq_i[source] after a delay).
 * One case, for op in DIV, FDIV.S, FSQRT.S and K = 0 to 60: a hardware loop of three
 * iterations whose body fills the store buffer with four stores, runs two MACs, the divide
 * and a MAC that ends the body; source 0 is requested 14 cycles after the case's store, so
 * that its entry falls while the first iteration's divide iterates in E1 and cancels it.
 * Source 0's handler stores the request of source 1 with delay K and returns: the MRET goes
 * back to the cancelled divide, which is replayed, and source 1 is requested K cycles after
 * the store right before that MRET, so its request falls on every cycle of the replay and of
 * the loop around it (for the smallest K before the MRET's decision: a tail-chain). Both
 * sources have level 5. The meter fails any entry above 12 cycles and, with irq_lat_count,
 * unless it measured exactly two entries per case (3 x 61 x 2). The program checks the
 * handlers' entry counts (codes 1, 2) and the last results of each op against the values the
 * operands give (codes 3 to 5); the scoreboard compares every retired result with the
 * reference model. */
#include "od_irq_test.h"
#include "od_irq_lat.h"
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

#define KMAX 60
#define CASES (3 * (KMAX + 1))
#define X_T1 6
#define X_A1 11
#define X_A2 12

  .option norvc
  .option norelax

  irq_lat_data 0x1
  .pushsection .data
  .balign 4
  .globl irq_lat_count
irq_lat_count:
  .word 2 * CASES
  .popsection

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j h_first                 /* source 0 */
  j h_second                /* source 1 */
bad:
  fail 99

/* The handlers touch s4, s5, s10 and s11 only: the shadow stack keeps loops, flags and
 * accumulators. */
  .balign 8
h_first:
  addi s10, s10, 1
  sw s4, 0(s5)              /* source 1, K cycles after this store */
  mret
  .balign 8
h_second:
  addi s11, s11, 1
  nop
  mret

/* One case of op: s4 = the request word of source 1 (set by the caller). */
.macro case_fn name, op
  .balign 8
\name:
  li t0, IRQ_LAT_GO(0, IRQ_LAT_ENTRY, 14)
  li t1, 3
  sw t0, 0(s5)
  lp_setup 0, X_T1, .Llast\@
  sw a1, 0(a3)
  sw a2, 4(a3)
  sw a1, 8(a3)
  sw a2, 12(a3)
  mac2_h 0, X_A1, X_A2
  mac2_h 1, X_A1, X_A2
  \op
  mac2_h 2, X_A1, X_A2
.Llast\@:
  mac2_h 3, X_A1, X_A2
  .rept 40
  nop
  .endr
  ret
.endm

.macro op_div
  div a0, a1, a2
.endm
.macro op_fdiv
  fdiv.s f3, f1, f2
.endm
.macro op_fsqrt
  fsqrt.s f4, f1
.endm

  case_fn case_div, op_div
  case_fn case_fdiv, op_fdiv
  case_fn case_fsqrt, op_fsqrt

/* K = 0..KMAX for the case function in s6 */
.macro sweep fn
  li s7, 0
.Lk\@:
  slli s4, s7, 16
  ori s4, s4, IRQ_LAT_GO(1, IRQ_LAT_ENTRY, 0)
  call \fn
  addi s7, s7, 1
  li t2, KMAX + 1
  blt s7, t2, .Lk\@
.endm

TEST_BEGIN
  li s10, 0
  li s11, 0
  irq_edge 0, 5
  irq_edge 1, 5
  irq_on vtab
  la s5, irq_lat_go
  li a1, 0x12345678
  li a2, 7
  la a3, lat_scratch
  li t0, 0x41200000         /* 10.0 */
  fmv.w.x f1, t0
  li t0, 0x40800000         /* 4.0 */
  fmv.w.x f2, t0
  sweep case_div
  sweep case_fdiv
  sweep case_fsqrt
  check s10, CASES, 1
  check s11, CASES, 2
  li t0, 0x12345678 / 7
  check_eq a0, t0, 3
  fmv.x.w t0, f3
  check t0, 0x40200000, 4   /* 2.5 */
  fmv.x.w t0, f4
  li t1, 0x404a62c2         /* sqrt(10.0), rounded to nearest */
  check_eq t0, t1, 5
  pass

  .section .bss
  .balign 8
lat_scratch:
  .space 16
