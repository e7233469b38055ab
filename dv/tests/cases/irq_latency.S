/* Interrupt entry and return latency in cycles, over pipeline states: idle (nops), a divide
 * in flight, a stream of MACs (one in E2 at the entry), and the store buffer full and
 * draining; each with the interrupt point moved over 8 positions. Source 0 is set pending by
 * a store to IPSET right after a read of mcycle (s1); the handler's first instruction, at
 * its vector, reads mcycle (s2); it sets mepc to the case's landing point, reads mcycle (s3)
 * and returns; the landing point reads mcycle (s4).
 *   entry: the IPSET write acts in c0 = W(store) + 1 (the controller's synchronized-request
 *   cycle); the first handler instruction is in D at c0 + LAT_ENTRY and reads mcycle at W,
 *   3 cycles later; the store is at W one cycle after the first read: s2 - s1 =
 *   LAT_ENTRY + 5.
 *   return: s4 - s3 = LAT_RETURN + 1
 *   (MRET in D at W(s3) - 2, the landing instruction in D at W(s4) - 3).
 * Every case must give exactly these figures. The minimum and maximum of both are left in
 * t0..t3 at irq_report for make bench. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

#define LAT_ENTRY  6
#define LAT_RETURN 6
#define X_A1 11
#define X_A2 12

  .option norvc
  .option norelax

  .pushsection .bss
  .balign 4
lat_entry:
  .space 4 * 64
lat_return:
  .space 4 * 64
  .popsection

  .text
  .balign 512
vtab:
  .rept 32
  j bad
  .endr
  /* source 0: the handler starts at its vector word */
  csrr s2, mcycle
  sub t2, s2, s1
  sw t2, 0(s10)
  csrw mepc, s7
  csrr s3, mcycle
  mret
bad:
  fail 99

/* One case: k nops between the IPSET store and the body. */
.macro lat_run k, body
  la s7, .Lland\@
  .balign 8
  csrr s1, mcycle
  sw s6, 0(s5)
  .rept \k
  nop
  .endr
  \body
  .rept 40
  nop
  .endr
  fail 98
  .balign 8
.Lland\@:
  csrr s4, mcycle
  sub t2, s4, s3
  sw t2, 256(s10)
  addi s10, s10, 4
.endm

.macro body_nop
  nop
.endm
.macro body_div
  div a0, a1, a2
.endm
.macro body_mac
  .rept 30
  mac2_h 0, X_A1, X_A2
  .endr
.endm
.macro body_sb
  .rept 8
  sw a1, 0(a3)
  sw a2, 4(a3)
  .endr
.endm

.macro lat_sweep body
  lat_run 0, \body
  lat_run 1, \body
  lat_run 2, \body
  lat_run 3, \body
  lat_run 4, \body
  lat_run 5, \body
  lat_run 6, \body
  lat_run 7, \body
.endm

TEST_BEGIN
  irq_edge 0, 5
  irq_on vtab
  li s5, OD_IRQ_BASE + OD_IRQ_IPSET(0)
  li s6, 1
  la s10, lat_entry
  li a1, 0x12345678
  li a2, 7
  la a3, lat_scratch
  lat_sweep body_nop
  lat_sweep body_div
  lat_sweep body_mac
  lat_sweep body_sb

  /* every figure exact; minimum and maximum for the report */
  la s10, lat_entry
  li s8, 32
  li s2, 0x7fffffff
  li s3, 0
  li s4, 0x7fffffff
  li s9, 0
check_loop:
  lw t2, 0(s10)
  check t2, LAT_ENTRY + 5, 1
  lw t3, 256(s10)
  check t3, LAT_RETURN + 1, 2
  bge t2, s2, 1f
  mv s2, t2
1:
  ble t2, s3, 2f
  mv s3, t2
2:
  bge t3, s4, 3f
  mv s4, t3
3:
  ble t3, s9, 4f
  mv s9, t3
4:
  addi s10, s10, 4
  addi s8, s8, -1
  bnez s8, check_loop
  .globl irq_report
irq_report:
  addi t0, s2, -5
  addi t1, s3, -5
  addi t2, s4, -1
  addi t3, s9, -1
  pass

  .pushsection .bss
  .balign 8
lat_scratch:
  .space 16
  .popsection
