/* od_irq_lat.h: pin events of the testbench's interrupt latency meter (od_irq_latency_meter).
 *
 * A store of IRQ_LAT_GO(src, kind, delay) to irq_lat_go makes the interrupt agent raise
 * irq_i[src] for 2 cycles, delay cycles after the store retires; kind selects what the meter
 * times from that request: IRQ_LAT_ENTRY the entry, IRQ_LAT_LATE a late arrival (the entry
 * re-vectoring an earlier one), IRQ_LAT_NONE nothing. irq_lat_data expect defines
 * irq_lat_go and irq_lat_expect (the figures the program must show: 1 entry, 2 late arrival,
 * 4 tail-chain, 8 return).
 */
#ifndef OD_IRQ_LAT_H
#define OD_IRQ_LAT_H

#define IRQ_LAT_ENTRY 0
#define IRQ_LAT_LATE  1
#define IRQ_LAT_NONE  2
#define IRQ_LAT_GO(src, kind, delay) (((delay) << 16) | ((kind) << 8) | (src))

.macro irq_lat_data expect
  .pushsection .data
  .balign 4
  .globl irq_lat_go
irq_lat_go:
  .word 0
  .globl irq_lat_expect
irq_lat_expect:
  .word \expect
  .popsection
.endm

#endif
