/* Timing: a mispredict whose younger load is an access through the AXI master port costs the
 * fixed 3 cycles (timing chapter, "Accesses outside the TCMs": mispredict of an older branch
 * while such an access is younger: 3 cycles, the access is squashed before it was issued;
 * "Control transfers": mispredict 3, fixed). Run with the device window's read response
 * delayed (+axi_dev_latency=N) and +axi_counts: a wrong-path load that reached the bus would
 * both cost its latency and show in the AXI memory agent's counts (table axi_counts: no read
 * of either address).
 * Each measured block is a different static taken branch executed once (BTB miss: the
 * fall-through is predicted) with a load right behind it on the wrong path: of a device
 * address (block 1) or of the AXI memory at 0x9000_0000 (block 2). Calibration: a not-taken
 * BNE and the instruction after it, which pair: 1 cycle. Expected: 3 * N more than the
 * calibration for N blocks. */
#include "od_timing.h"

/* Device window of the testbench's AXI memory agent. */
#define DEV 0xA0000000
#define N 8

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 2
  .word DEV + 0x40, 0, 0
  .word axi_word, 0, 0

  .section .axidata, "aw"
  .balign 8
axi_word:
  .word 0x12345678, 0

  .text
.macro body_dev
  beq zero, zero, .Ltarget\@
  lw a6, 0x40(s2)            /* skipped */
.Ltarget\@:
.endm

.macro body_mem
  beq zero, zero, .Ltarget\@
  lw a6, 0(s3)               /* skipped */
.Ltarget\@:
.endm

.macro body_not_taken
  bne zero, zero, .Lnever\@
  addi a7, a7, 1
.Lnever\@:
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, DEV
  la s3, axi_word
  li a6, 0
  li a7, 0
  time_block s1, body_not_taken, N
  time_block s0, body_dev, N
  time_block s4, body_mem, N
  check a6, 0, 1
  check a7, 3 * N, 2
  check s1, N, 3
  sub a0, s0, s1
  check a0, 3 * N, 4
  sub a0, s4, s1
  check a0, 3 * N, 5
  .option pop
  pass
