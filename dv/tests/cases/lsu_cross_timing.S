/* Timing: a misaligned DTCM load that runs into the next 8-byte row (read from both banks in
 * one access) takes the cycles of an aligned load (timing table, load row: load-use 1, no
 * extra cycle, no replay). Each measured block is checked against the same block with
 * aligned addresses, and the first ones against the timing chapter's load latency:
 * - LW across a row from bank 0 into bank 1, and its use by the next instruction: one stall
 *   per block ((OD_SPEC_L_LOAD - 1) * N over the block with an independent ADD, which pairs
 *   with the load: N cycles); the same as the aligned LW and its use; the crossing from
 *   bank 1 into bank 0 of the next row and LH across a row the same;
 * - FLW across a row and an FP consumer; PLW with post-modify across rows and its use;
 * - PLXY with both halves across rows and post-modify: one per cycle, and with its use;
 *   MAC2.HQ paired with such a PLXY (the FIR inner-loop pair): one pair per cycle;
 * - two crossing loads back to back: the cycles of two aligned loads.
 * Pointers are modulo over 64-byte buffers with modifier 8, so every access of a crossing
 * pointer stays at row offset 6. */
#include "od_timing.h"
#include "od_dsp_asm.h"

#define N 16

  .section .data
  .balign 16
xbuf:
  .word 0x00010002, 0x00030004, 0x00050006, 0x00070008
  .word 0x0009000a, 0x000b000c, 0x000d000e, 0x000f0010
  .word 0x00110012, 0x00130014, 0x00150016, 0x00170018
  .word 0x0019001a, 0x001b001c, 0x001d001e, 0x001f0020
  .word 0x00210022, 0x00230024
  .section .ydata, "aw"
  .balign 16
ybuf:
  .word 0x10002000, 0x30004000, 0x50006000, 0x70007fff
  .word 0x00010001, 0x00020002, 0x00030003, 0x00040004
  .word 0x10002000, 0x30004000, 0x50006000, 0x70007fff
  .word 0x00010001, 0x00020002, 0x00030003, 0x00040004
  .word 0x00050005, 0x00060006

.macro body_cross_use
  lw a1, 6(s2)
  add a3, a1, a3
.endm
.macro body_cross_indep
  lw a1, 6(s2)
  add a3, a4, a3
.endm
.macro body_align_use
  lw a1, 4(s2)
  add a3, a1, a3
.endm
.macro body_cross10_use
  lw a1, 14(s2)
  add a3, a1, a3
.endm
.macro body_lh_cross_use
  lh a1, 7(s2)
  add a3, a1, a3
.endm
.macro body_lh_align_use
  lh a1, 6(s2)
  add a3, a1, a3
.endm
.macro body_flw_cross
  flw f1, 6(s2)
  fadd.s f2, f1, f2
.endm
.macro body_flw_align
  flw f1, 4(s2)
  fadd.s f2, f1, f2
.endm
.macro body_plw_cross_use
  plw 11, 0, 1
  add a3, a1, a3
.endm
.macro body_plw_align_use
  plw 11, 1, 1
  add a3, a1, a3
.endm
.macro body_plxy_cross
  plxy 10, 11, 0, 0, 3
.endm
.macro body_plxy_cross_use
  plxy 10, 11, 0, 0, 3
  add a3, a0, a3
.endm
.macro body_plxy_align_use
  plxy 10, 11, 1, 1, 3
  add a3, a0, a3
.endm
.macro body_fir_cross
  mac2_hq 0, 10, 11
  plxy 10, 11, 0, 0, 3
  mac2_hq 0, 12, 13
  plxy 12, 13, 0, 0, 3
.endm
.macro body_b2b_cross
  lw a1, 6(s2)
  lw a5, 14(s2)
.endm
.macro body_b2b_align
  lw a1, 4(s2)
  lw a5, 12(s2)
.endm

/* pointer p over a 64-byte modulo buffer at breg, first address breg + off, modifier 8 */
.macro ptr_mod p, breg, off
  addi t2, x\breg, \off
  pset \p, 7
  bset \p, \breg
  li t2, 64
  lset \p, 7
  li t2, 8
  mset \p, 7
  li t2, 1
  pmode \p, 7
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, xbuf
  la s3, ybuf
  li a4, 1
  fmv.w.x f2, zero
  /* p0, p4 crossing (row offset 6); p1, p5 aligned (row offset 4) */
  ptr_mod 0, 18, 6
  ptr_mod 4, 19, 6
  ptr_mod 1, 18, 4
  ptr_mod 5, 19, 4
  acc_clr 0
  time_block s0, body_cross_use, N
  time_block s1, body_cross_indep, N
  time_block s4, body_align_use, N
  check s1, N, 1                /* calibration: the crossing LW pairs with the ADD */
  sub a0, s0, s1
  check a0, (OD_SPEC_L_LOAD - 1) * N, 2
  check_eq s0, s4, 3
  time_block s5, body_cross10_use, N
  check_eq s5, s4, 4
  time_block s5, body_lh_cross_use, N
  time_block s6, body_lh_align_use, N
  check_eq s5, s6, 5
  check_eq s5, s4, 6
  time_block s5, body_flw_cross, N
  time_block s6, body_flw_align, N
  check_eq s5, s6, 7
  time_block s5, body_plw_cross_use, N
  time_block s6, body_plw_align_use, N
  check_eq s5, s6, 8
  check_eq s5, s4, 9
  time_block s5, body_plxy_cross, N
  check s5, N, 10
  time_block s5, body_plxy_cross_use, N
  time_block s6, body_plxy_align_use, N
  check_eq s5, s6, 11
  check_eq s5, s4, 12
  time_block s5, body_fir_cross, N
  check s5, 2 * N, 13
  time_block s5, body_b2b_cross, N
  time_block s6, body_b2b_align, N
  check_eq s5, s6, 14
  check s6, 2 * N, 15
  .option pop
  pass
