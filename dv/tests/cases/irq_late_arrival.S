/* Late arrival timed from the interrupt pins (trap unit page, late arrival; timing chapter,
 * interrupt entry: the re-vectored handler's first instruction is in D in c6 of the later
 * request, within the 12-cycle bound). Source 1 (level 3) and then source 2 (level 9) are
 * requested through the pins, source 2 o cycles after source 1, o swept from 0 to 9: for the
 * offsets at which source 2 is presented while the entry of source 1 is under way, the entry
 * is re-vectored to source 2 with no new frame, and source 1, withdrawn, is entered after
 * source 2's handler returns (by tail-chain); at the other offsets source 2 preempts source
 * 1's handler or comes first. od_irq_latency_meter times every entry, tail-chain and return
 * and requires at least one re-vector. Each handler adds its weight to s11; the program
 * checks that every case ran both handlers once. */
#include "od_irq_test.h"
#include "od_irq_lat.h"


  .option norvc
  .option norelax

  irq_lat_data 0x2

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j bad                     /* source 0 */
  j h_low                   /* source 1 */
  j h_high                  /* source 2 */
bad:
  fail 99

  .balign 8
h_low:
  addi s11, s11, 1
  nop
  nop
  nop
  mret
h_high:
  addi s11, s11, 16
  nop
  nop
  nop
  mret

TEST_BEGIN
  irq_edge 1, 3
  irq_edge 2, 9
  irq_on vtab
  la s5, irq_lat_go
  li s11, 0
  .set .Lo, 0
  .rept 10
  li t0, IRQ_LAT_GO(1, IRQ_LAT_NONE, 1)
  li t1, IRQ_LAT_GO(2, IRQ_LAT_LATE, .Lo)
  sw t0, 0(s5)
  sw t1, 0(s5)
  .rept 60
  nop
  .endr
  .set .Lo, .Lo + 1
  .endr
  check s11, 10 * 17, 1
  pass
