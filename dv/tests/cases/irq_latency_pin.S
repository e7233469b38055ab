/* Interrupt entry, return and tail-chain timing from the interrupt pins (timing chapter,
 * interrupt entry and return; requirement: entry at most 12 cycles from the synchronized
 * request to the first handler instruction in D, return at most 8). The testbench's
 * od_irq_latency_meter raises irq_i on request (a store to irq_lat_go: source, kind, delay),
 * takes c0 at the synchronizer's output and the D cycles from the retirement port, and fails
 * a figure above its bound.
 * Combined worst case: each case starts a hardware loop whose body fills the store buffer
 * with four stores, runs a MAC stream and a divide and ends on a MAC, and requests source 0
 * through the pin; the delay is swept over 48 cycles, so that the entry falls on every cycle
 * of the body: with the divide iterating in E1, a MAC in E2, the loop end in fetch and the
 * store buffer draining. Source 0 enters through the vector table (OD_IRQ_VECTORS_HEAD, the
 * table word a jump to the handler); source 1 has its SRC_VEC entry with HWV set, at the same
 * handler, so with hardware vectoring its handler's first instruction is at the vector.
 * Tail-chain: source 3 (level 2) is requested while the handler of source 4 (level 6) runs;
 * the MRET of source 4 chains into it. Every handler counts its entries in s11; the counts
 * are checked. */
#include "od_irq_test.h"
#include "od_irq_lat.h"
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

#define X_T1 6
#define X_A1 11
#define X_A2 12

  .option norvc
  .option norelax

  irq_lat_data 0xd

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j h_entry                 /* source 0 */
  j h_entry                 /* source 1 (SRC_VEC.HWV: entered at h_entry directly) */
  j bad
  j h_chained               /* source 3 */
  j h_long                  /* source 4 */
bad:
  fail 99

/* The handlers touch s11 only: the shadow stack keeps the loops, flags and accumulators.
 * The MRET has no register dependence (it issues alone, unstalled). */
  .balign 8
h_entry:
  addi s11, s11, 1
  nop
  nop
  nop
  mret
h_long:
  addi s11, s11, 16
  .rept 40
  nop
  .endr
  mret
h_chained:
  addi s11, s11, 256
  nop
  nop
  nop
  mret

/* One worst-case case: request source src d cycles after the store, then a loop of three
 * iterations over the body. */
.macro wc_case src, d
  li t0, IRQ_LAT_GO(\src, IRQ_LAT_ENTRY, \d)
  li t1, 3
  sw t0, 0(s5)
  lp_setup 0, X_T1, .Lwc_last\@
  sw a1, 0(a3)
  sw a2, 4(a3)
  sw a1, 8(a3)
  sw a2, 12(a3)
  mac2_h 0, X_A1, X_A2
  mac2_h 1, X_A1, X_A2
  div a0, a1, a2
  mac2_h 2, X_A1, X_A2
.Lwc_last\@:
  mac2_h 3, X_A1, X_A2
  .rept 24
  nop
  .endr
.endm

.macro wc_sweep src
  .set .Ld, 0
  .rept 48
  wc_case \src, .Ld
  .set .Ld, .Ld + 1
  .endr
.endm

TEST_BEGIN
  li s11, 0
  irq_edge 0, 5
  irq_edge 1, 5
  irq_edge 3, 2
  irq_edge 4, 6
  la t0, h_entry
  ori t0, t0, OD_IRQ_VEC_HWV
  li t1, OD_IRQ_BASE + OD_IRQ_SRC_VEC(1)
  sw t0, 0(t1)
  irq_on vtab
  la s5, irq_lat_go
  li a1, 0x12345678
  li a2, 7
  la a3, lat_scratch
  wc_sweep 0
  wc_sweep 1
  check s11, 96, 1

  /* tail-chain: source 3 waits below the running handler of source 4 */
  li s11, 0
  .set .Lt, 0
  .rept 8
  li t0, IRQ_LAT_GO(4, IRQ_LAT_ENTRY, 0)
  sw t0, 0(s5)
  li t0, IRQ_LAT_GO(3, IRQ_LAT_NONE, 12 + .Lt)
  sw t0, 0(s5)
  .rept 80
  nop
  .endr
  .set .Lt, .Lt + 1
  .endr
  check s11, 8 * (16 + 256), 2
  pass

  .section .bss
  .balign 8
lat_scratch:
  .space 16
