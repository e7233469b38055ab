/* Benchmark: engine command sequences through the AXI master port (make bench), the control
 * code of an accelerator's matrix engine. A command is four descriptor stores and a doorbell
 * store to device registers (the testbench's AXI device window), then a poll of the
 * engine's status word until its done bit is set (here set before, so one read; the read, a
 * device load, waits for the B responses of the five stores: programmer's model, "Memory
 * attributes"). The AXI memory agent answers reads and writes with a fixed slave latency of
 * LAT cycles (simulation registers axi_slave_ctl). NCMD commands run twice:
 *   plain: the cycles and instructions of the NCMD commands;
 *   timed: each command's five stores between two reads of mcycle, and the same two reads
 *     with nothing between: their sums over the NCMD commands, whose difference is the
 *     cycles of the stores.
 * At bench_report t0..t3: plain cycles, plain instructions, the timed stores' cycle sum, the
 * empty pair's sum; make bench reports cycles per command (t0 / NCMD) and cycles per store
 * ((t2 - t3) / (5 * NCMD)). The status values are checked. */
#include "od_ext.h"

#define NCMD 16
#define LAT 4
#define DESC 0x300
#define DOORBELL 0x310
#define STATUS 0x318

  ext_ctl_data

/* the five stores of command k (descriptor words from s4.., doorbell k) */
.macro cmd_stores
  sw s4, DESC + 0(s2)
  sw s5, DESC + 4(s2)
  sw s6, DESC + 8(s2)
  sw s7, DESC + 12(s2)
  sw s3, DOORBELL(s2)
.endm

/* the status poll */
.macro cmd_poll
1:
  lw a1, STATUS(s2)
  andi a1, a1, 1
  beqz a1, 1b
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, EXT_DEV
  li t2, 1
  sw t2, STATUS(s2)
  ext_rd_latency LAT
  ext_b_latency LAT
  li s4, 0x10001000
  li s5, 0x20002000
  li s6, 0x00000100
  li s7, 0x00000007
  lw t2, STATUS(s2)

  /* plain */
  li s3, 0
  li s8, NCMD
  .balign 8
  csrr s10, mcycle
  csrr s11, minstret
2:
  addi s3, s3, 1
  cmd_stores
  cmd_poll
  addi s4, s4, 64
  bne s3, s8, 2b
  csrr t3, minstret
  csrr t2, mcycle
  sub s10, t2, s10
  sub s11, t3, s11

  /* timed */
  li s3, 0
  li a4, 0
  li a5, 0
3:
  addi s3, s3, 1
  .balign 8
  csrr t0, mcycle
  cmd_stores
  csrr t1, mcycle
  sub t1, t1, t0
  add a4, a4, t1
  cmd_poll
  .balign 8
  csrr t0, mcycle
  csrr t1, mcycle
  sub t1, t1, t0
  add a5, a5, t1
  bne s3, s8, 3b

  lw t2, DOORBELL(s2)
  check t2, NCMD, 1
  lw t2, DESC(s2)
  check_eq t2, s4, 2
  ext_rd_latency 0
  ext_b_latency 0
  .globl bench_report
bench_report:
  mv t0, s10
  mv t1, s11
  mv t2, a4
  mv t3, a5
  pass
  .option pop
