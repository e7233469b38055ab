/* The entry before a CSR instruction in W (trap unit page, interrupt entry; timing chapter,
 * entry latency: a CSR, system or loop-unit instruction in W adds nothing). Source 0 is
 * requested through the pin while a stream of 120 CSR reads runs; od_irq_latency_meter times
 * the entry against the 12-cycle bound, with the request placed at 8 points of the stream. The
 * handler records mepc, which must point into the stream (the CSR read the entry came before,
 * replayed after the return), and mcause; the program checks both and the entry count. */
#include "od_irq_test.h"
#include "od_irq_lat.h"

  .option norvc
  .option norelax

  irq_lat_data 0x9          /* entry, return */

  .section .bss
  .balign 4
rec:
  .space 8 * 8

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j h0                      /* source 0 */
bad:
  fail 99

/* Records mcause and mepc in rec[s11]; s11 counts the entries. */
h0:
  slli t3, s11, 3
  la t4, rec
  add t3, t3, t4
  csrr t4, mcause
  sw t4, 0(t3)
  csrr t4, mepc
  sw t4, 4(t3)
  addi s11, s11, 1
  mret

.macro csr_case d
  li t0, IRQ_LAT_GO(0, IRQ_LAT_ENTRY, \d)
  sw t0, 0(s5)
  .rept 120
  csrr t1, mscratch
  .endr
.endm

TEST_BEGIN
  irq_edge 0, 5
  irq_on vtab
  la s5, irq_lat_go
  li s11, 0
stream_start:
  .set .Ld, 0
  .rept 8
  csr_case 4 + 5 * .Ld
  .set .Ld, .Ld + 1
  .endr
  la s7, stream_start
  la s8, stream_end
stream_end:
  check s11, 8, 1
  /* every entry: cause 32, mepc inside the stream on a CSR read */
  la s9, rec
  li s10, 8
1:
  lw t1, 0(s9)
  check t1, OD_IRQ_MCAUSE(0), 2
  lw t1, 4(s9)
  bltu t1, s7, 2f
  bgeu t1, s8, 2f
  addi s9, s9, 8
  addi s10, s10, -1
  bnez s10, 1b
  pass
2:
  fail 3
