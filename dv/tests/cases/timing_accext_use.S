/* Timing: the GPR result of ACC.EXT is available from W, so an instruction that uses it
 * right behind costs one stall cycle (timing table: like a load). Measured block: ACC.EXT
 * then a dependent ADD: 2 cycles per block (the ADD pairs with the next ACC.EXT). Calibration
 * block: ACC.EXT and an independent ADD, which pair: 1 cycle. A MAC right before ACC.EXT on
 * the same accumulator does not stall (third block: MAC, then ACC.EXT paired with an ALU
 * instruction: 2 cycles per block, the MAC and the extract forwarding inside the MAC unit). */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

.macro body_use
  acc_ext 13, 0, 0
  add a4, a3, a4
.endm

.macro body_indep
  acc_ext 13, 0, 0
  add a4, a5, a4
.endm

.macro body_mac_ext
  mac2_h 0, 11, 12
  acc_ext 13, 0, 0
  addi a5, a5, 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  li a1, 0x00000001
  li a2, 0x00000001
  li t0, 3
  acc_wlo 0, 5
  li a4, 0
  li a5, 0
  time_block s0, body_use, N
  time_block s1, body_indep, N
  time_block s2, body_mac_ext, N
  check s1, N, 1
  sub a0, s0, s1
  check a0, N, 2
  check s2, 2 * N, 3
  .option pop
  pass
