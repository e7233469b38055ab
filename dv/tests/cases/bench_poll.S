/* Benchmark: a polling loop on a core-local peripheral register (make bench). The loop is
 * LW of the interrupt controller's IP[0]; ANDI of one bit; BEQZ back while the bit is clear:
 * the bit of edge source 3 (enabled in no IE, so it only pends), which the interrupt agent
 * sets with a pulse (irq_periodic_cfg) after about 3,000 and 9,000 cycles. Two polls, each
 * between reads of mcycle and minstret; the second waits 6,000 cycles longer. At bench_report
 * t0..t3: the cycles and instructions of the second poll minus those of the first, and the
 * second poll's cycles and instructions: the difference is whole iterations (3 instructions
 * each) with the fixed cost of entering and leaving a poll cancelled, so make bench reports
 * cycles per iteration = 3 * t0 / t1. */
#include "od_test.h"
#include "od_irq.h"

#define SRC 3

  .data
  .balign 4
  .globl irq_periodic_cfg
irq_periodic_cfg:
  .word SRC, 3000, 6000, 2

/* one poll: dst_c, dst_i = its cycles and instructions */
.macro poll dst_c, dst_i
  .balign 8
  csrr s6, mcycle
  csrr s7, minstret
1:
  lw a1, 0(s2)
  andi a1, a1, 1 << SRC
  beqz a1, 1b
  csrr s9, minstret
  csrr s8, mcycle
  sub \dst_c, s8, s6
  sub \dst_i, s9, s7
  li t2, 1 << SRC
  sw t2, 0(s3)              /* IPCLR: the next poll waits for the next pulse */
.endm

TEST_BEGIN
  .option push
  .option norvc
  li t0, OD_IRQ_BASE
  li t1, 1 << SRC
  sw t1, OD_IRQ_TRIG(0)(t0)
  li s2, OD_IRQ_BASE + OD_IRQ_IP(0)
  li s3, OD_IRQ_BASE + OD_IRQ_IPCLR(0)
  sw t1, 0(s3)
  poll s4, s5
  poll s10, s11
  sub s4, s10, s4
  sub s5, s11, s5
  .globl bench_report
bench_report:
  mv t0, s4
  mv t1, s5
  mv t2, s10
  mv t3, s11
  pass
  .option pop
