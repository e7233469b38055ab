/* Vectored interrupt entry per source: each edge source of a list (those below the
 * configuration's source count) is set pending through IPSET and must enter through its own
 * vector word (the stub tells the source), with mcause = 0x8000_0000 | (32 + source), once,
 * and return to the interrupted code. */
#include "od_irq_test.h"

  irq_log_data 8

  .text
  irq_vectors vtab, 64

irq_exception:
  fail 99

irq_action:
  ret

/* Source src at priority prio: skipped when the configuration has fewer sources. */
.macro try_src src, prio, code
  irq_rd t0, OD_IRQ_INFO
  andi t0, t0, 0xff
  li t1, \src
  bgeu t1, t0, .Lskip\@
  irq_log_reset
  irq_edge \src, \prio
  irq_set \src
  .rept 16
  nop
  .endr
  check_log 0, (LOG_ENTER | \src), \code
  check_log 1, (LOG_EXIT | \src), \code + 1
  check_log_len 2, \code + 2
.Lskip\@:
.endm

TEST_BEGIN
  irq_on vtab
  try_src 0, 1, 10
  try_src 1, 15, 20
  try_src 5, 7, 30
  try_src 14, 3, 40
  try_src 15, 9, 50
  try_src 16, 2, 60
  try_src 31, 4, 70
  try_src 32, 5, 80
  try_src 45, 6, 90
  try_src 63, 8, 100
  /* No entry without an enabled, pending source. */
  irq_log_reset
  .rept 16
  nop
  .endr
  check_log_len 0, 110
  pass
