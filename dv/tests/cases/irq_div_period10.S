/* Forward progress of cancelled divides under an interrupt 10 cycles after every return
 * (requirement: an interrupt cancels and replays a divide; integer pipes and FPU pages): the
 * handler of edge source 3 (level 4) counts its entries and, until the program is done,
 * requests source 3 again through the pins 10 cycles after its last store (od_irq_latency_meter,
 * irq_lat_go, not timed), so that the program runs for some 10 cycles between entries, less
 * than a divide takes. Meanwhile the program runs 12 DIV and 12 REM instructions (34 cycles
 * each in E1), then 6 FDIV.S and 6 FSQRT.S (28 cycles), each followed by a check of its
 * result (codes 10 + n, 40 + n, 70 + n, 80 + n): every one must complete with its right
 * result although entries cancel it. The entry count must show that the requests came
 * during the divides: at least 36 entries, one per divide (code 2). */
#include "od_irq_test.h"
#include "od_irq_lat.h"

  .option norvc

  irq_lat_data 0

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j bad
  j bad
  j bad
  j h3                      /* source 3 */
bad:
  fail 99

h3:
  addi s11, s11, 1
  sw s4, 0(s5)              /* irq_lat_go, or lat_stop once the program is done */
  mret

.macro div_check n
  li a1, 1000003 * (\n + 7)
  li a2, \n + 3
  div a3, a1, a2
  li t1, (1000003 * (\n + 7)) / (\n + 3)
  check_eq a3, t1, 10 + \n
  rem a4, a1, a2
  li t1, (1000003 * (\n + 7)) % (\n + 3)
  check_eq a4, t1, 40 + \n
.endm

/* FDIV.S 10.0 / 2^n and FSQRT.S of 4^(n+1): exact results */
.macro fp_check n
  li t0, 0x3f800000 + ((\n) << 23)
  fmv.w.x f2, t0
  fdiv.s f3, f1, f2
  fmv.x.w t0, f3
  li t1, 0x41200000 - ((\n) << 23)
  check_eq t0, t1, 70 + \n
  li t0, 0x40800000 + ((2 * (\n)) << 23)
  fmv.w.x f4, t0
  fsqrt.s f5, f4
  fmv.x.w t0, f5
  li t1, 0x40000000 + ((\n) << 23)
  check_eq t0, t1, 80 + \n
.endm

TEST_BEGIN
  li s11, 0
  irq_edge 3, 4
  irq_on vtab
  la s5, irq_lat_go
  li s4, IRQ_LAT_GO(3, IRQ_LAT_NONE, 10)
  sw s4, 0(s5)
  .set .Ln, 0
  .rept 12
  div_check .Ln
  .set .Ln, .Ln + 1
  .endr
  li t0, 0x41200000         /* 10.0 */
  fmv.w.x f1, t0
  .set .Ln, 0
  .rept 6
  fp_check .Ln
  .set .Ln, .Ln + 1
  .endr
  la s5, lat_stop
  .rept 100
  nop
  .endr
  li t1, 36
  blt s11, t1, 3f
  pass
3:
  fail 2

  .section .bss
  .balign 4
lat_stop:
  .space 4
