/* Timing: the dual X/Y load issues as one instruction per cycle, and its post-modify of both
 * pointers costs no extra cycle (the pointer file is updated at the end of E1). Block 1:
 * PLXY with post-modify of X and Y: N cycles for N blocks. Block 2: PLXY without modify:
 * N cycles. Block 3: MAC2.HQ paired with PLXY post-modify (the FIR inner-loop pair: the MAC
 * uses the data of the PLXY two pairs earlier and is older than the PLXY that reloads its
 * registers): N cycles. Pointers are modulo over 32-byte
 * buffers in the X and Y DTCM. */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

  .section .data
  .balign 8
xbuf:
  .word 0x00010002, 0x00030004, 0x00050006, 0x00070008
  .word 0x0009000a, 0x000b000c, 0x000d000e, 0x000f0010
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x10002000, 0x30004000, 0x50006000, 0x70007fff
  .word 0x00010001, 0x00020002, 0x00030003, 0x00040004

.macro body_post
  plxy 10, 11, 0, 0, 3
.endm

.macro body_plain
  plxy 10, 11, 0, 0, 0
.endm

.macro body_fir
  mac2_hq 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_hq 0, 12, 13
  plxy 12, 13, 0, 0, 3
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, xbuf
  la s3, ybuf
  li t2, 32
  li a4, 4
  li a5, 1
  pset 0, 18
  bset 0, 18
  lset 0, 7
  mset 0, 14
  pmode 0, 15
  pset 4, 19
  bset 4, 19
  lset 4, 7
  mset 4, 14
  pmode 4, 15
  acc_clr 0
  time_block s0, body_post, N
  time_block s1, body_plain, N
  time_block s4, body_fir, N
  check s0, N, 1
  check s1, N, 2
  check s4, 2 * N, 3
  .option pop
  pass
