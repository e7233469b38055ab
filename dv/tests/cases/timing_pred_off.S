/* Timing: a predicated-off instruction has the same timing as when it executes. Blocks with
 * f0 set (predicate 1 true) and f1 clear (predicate 2 false): a MAC2.HQ paired with a dual
 * X/Y load (one cycle per block either way), a pointer load whose result the next
 * instruction uses (one stall either way), and ACC.EXT whose result the next instruction uses
 * (one stall either way). */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

  .section .data
  .balign 8
xbuf:
  .word 1, 2, 3, 4, 5, 6, 7, 8
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 9, 10, 11, 12, 13, 14, 15, 16

.macro body_pair_on
  mac2_hq 0, 10, 11, 1
  plxy 12, 13, 0, 0, 3, 1
.endm
.macro body_pair_off
  mac2_hq 0, 10, 11, 2
  plxy 12, 13, 0, 0, 3, 2
.endm
.macro body_load_on
  plw 14, 1, 0, 0, 1
  add a6, a4, a6
.endm
.macro body_load_off
  plw 14, 1, 0, 0, 2
  add a6, a4, a6
.endm
.macro body_ext_on
  acc_ext 14, 0, 0, 0, 0, 0, 1
  add a6, a4, a6
.endm
.macro body_ext_off
  acc_ext 14, 0, 0, 0, 0, 0, 2
  add a6, a4, a6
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
  pset 1, 18
  li a6, 0
  li t2, 1                   /* f0 set, f1 clear; the instructions below write no flag */
  csrw OD_CSR_DSPFLAGS, t2
  cmpi 0, 0, 0, 0
  cmpi 1, 1, 0, 0
  time_block s0, body_pair_on, N
  time_block s1, body_pair_off, N
  check s0, N, 1
  check s1, N, 2
  time_block s4, body_load_on, N
  time_block s5, body_load_off, N
  check s4, 2 * N, 3
  check s5, 2 * N, 4
  time_block s6, body_ext_on, N
  time_block s7, body_ext_off, N
  check s6, 2 * N, 5
  check s7, 2 * N, 6
  .option pop
  pass
