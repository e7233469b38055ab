/* Misaligned DTCM loads. The X and Y DTCMs are two banks interleaved on 64-bit rows (address
 * bit 3); a halfword or word load whose bytes all lie in one DTCM returns the bytes at its
 * address at any byte offset, inside one row (one read of one bank) and also when it runs
 * into the next row (into the other bank, or into the next row of bank 0), with the timing of
 * an aligned load; one in a DTCM's last row that runs past the DTCM's end traps with cause 4
 * and mtval its address, writing nothing. Checked here, each against the same bytes read one
 * at a time with LBU:
 * - LH, LHU, LW and FLW at every byte offset of four rows of the X DTCM (bank 0, bank 1, then
 *   bank 0 of the next row) and LH, LW at every offset of two rows of the Y DTCM;
 * - back to back: a misaligned load and its consumer, then a load across a row;
 * - PLW and PLH at odd halfword and odd byte addresses with post- and pre-modify, a PLW into
 *   the next row (performed, the pointer moves), and a PLW past the end of the X DTCM that
 *   traps without moving its pointer; LW past the end of the X DTCM, LH past the end of the
 *   Y DTCM (cause 4, the destination unchanged);
 * - a load right behind a buffered store: its first word, its second word or both covered
 *   by the store buffer (forwarded), partly covered (the load replays);
 * - a two-tap Q15 filter over the unshifted sample buffer, one LW per output against two LH:
 *   at the outputs whose sample pair lies in one row (halfword addresses 2 mod 8), and at
 *   every halfword address (pairs across rows included); each sum of outputs is also checked
 *   against the value computed from the sample bytes with the specification's Q15
 *   arithmetic. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 32
xsmp:
  .byte 0x81, 0xa6, 0xcb, 0xf0, 0x15, 0x3a, 0x5f, 0x84
  .byte 0xa9, 0xce, 0xf3, 0x18, 0x3d, 0x62, 0x87, 0xac
  .byte 0xd1, 0xf6, 0x1b, 0x40, 0x65, 0x8a, 0xaf, 0xd4
  .byte 0xf9, 0x1e, 0x43, 0x68, 0x8d, 0xb2, 0xd7, 0xfc
  .balign 8
xst:
  .space 16

  .section .ydata, "aw"
  .balign 16
ysmp:
  .byte 0xf3, 0x28, 0x5d, 0x92, 0xc7, 0xfc, 0x31, 0x66
  .byte 0x9b, 0xd0, 0x05, 0x3a, 0x6f, 0xa4, 0xd9, 0x0e

  .section .bss
  .balign 4
rec:
  .space 8

  .text
  .balign 4
handler:
  la t1, rec
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

/* a0 = the a1 bytes at address a0, little-endian, read with LBU; uses t0, t1, t2 */
ref_bytes:
  add t0, a0, a1
  li t1, 0
1:
  addi t0, t0, -1
  lbu t2, 0(t0)
  slli t1, t1, 8
  or t1, t1, t2
  bne t0, a0, 1b
  mv a0, t1
  ret

/* Expected value of a load of size bytes at base + off into a0 (sign-extended when sgn). */
.macro expect base, off, size, sgn
  addi a0, \base, \off
  li a1, \size
  jal ra, ref_bytes
  .if \sgn && (\size < 4)
  slli a0, a0, 32 - 8 * \size
  srai a0, a0, 32 - 8 * \size
  .endif
.endm

/* "insn" must trap with cause 4 and mtval = base + off, leaving a2 unchanged. */
.macro expect_misaligned insn, base, off, code
  sw zero, 0(s1)
  li a2, 0x5a5a5a5a
  \insn
  lw t2, 0(s1)
  check t2, 4, \code
  lw t2, 4(s1)
  addi t3, \base, \off
  check_eq t2, t3, \code + 1
  check a2, 0x5a5a5a5a, \code + 2
.endm

/* op of size bytes at base + off inside a DTCM: performed at any offset, also across rows. */
.macro load_at op, size, sgn, base, off, code
  li a2, 0x5a5a5a5a
  \op a2, \off(\base)
  expect \base, \off, \size, \sgn
  check_eq a2, a0, \code
.endm

/* Pointer ptr = base + off in linear mode with modifier mod (uses t0). */
.macro ptr_linear ptr, base, off, mod
  addi t0, \base, \off
  pset \ptr, 5
  li t0, \mod
  mset \ptr, 5
  pmode \ptr, 0
.endm

/* op through pointer ptr in address mode amode must return the bytes at base + off. */
.macro ptr_load_at op, ptr, amode, size, sgn, base, off, code
  \op 12, \ptr, \amode
  expect \base, \off, \size, \sgn
  check_eq a2, a0, \code
.endm

.macro flw_at base, off, code
  flw f1, \off(\base)
  fmv.x.w a2, f1
  expect \base, \off, 4, 0
  check_eq a2, a0, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, xsmp
  la s1, rec
  la s2, ysmp
  /* every size at every byte offset of four X DTCM rows and two Y DTCM rows */
  .irp off, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28
  load_at lh, 2, 1, s0, \off, 1000 + 10 * \off
  load_at lhu, 2, 0, s0, \off, 1003 + 10 * \off
  load_at lw, 4, 0, s0, \off, 1006 + 10 * \off
  flw_at s0, \off, 1009 + 10 * \off
  .endr
  .irp off, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  load_at lh, 2, 1, s2, \off, 2000 + 10 * \off
  load_at lw, 4, 0, s2, \off, 2003 + 10 * \off
  .endr
  /* back to back: a misaligned load, then its consumer, then a misaligned load from bank 1
   * into the next row of bank 0 of the same port */
  lw a3, 2(s0)
  addi a4, a3, 1
  lw a5, 13(s0)
  mv a6, a5
  expect s0, 2, 4, 0
  addi a0, a0, 1
  check_eq a4, a0, 3000
  expect s0, 13, 4, 0
  check_eq a6, a0, 3002
  expect s0, 13, 2, 0
  lhu a5, 13(s0)
  check_eq a5, a0, 3001

  /* PLW at odd halfword addresses (2 mod 8), post-modify by 8 */
  ptr_linear 0, s0, 2, 8
  ptr_load_at plw, 0, 1, 4, 0, s0, 2, 3010
  ptr_load_at plw, 0, 1, 4, 0, s0, 10, 3011
  ptr_load_at plw, 0, 1, 4, 0, s0, 18, 3012
  pget 13, 0
  addi t0, s0, 26
  check_eq a3, t0, 3013
  /* PLH at odd bytes, pre-modify by 8: 9, 17 */
  ptr_linear 1, s0, 1, 8
  ptr_load_at plh, 1, 2, 2, 1, s0, 9, 3014
  ptr_load_at plh, 1, 2, 2, 1, s0, 17, 3015
  /* PLW into the next row: performed, the pointer moves by 4 */
  ptr_linear 2, s0, 6, 4
  li a2, 0x5a5a5a5a
  ptr_load_at plw, 2, 1, 4, 0, s0, 6, 3020
  pget 13, 2
  addi t0, s0, 10
  check_eq a3, t0, 3023
  /* past the end of a DTCM: cause 4, nothing written. The X DTCM ends at the stack top, the
   * Y DTCM (the same size) 1 MB above. A PLW in the last X row, post-modify by 4: the pointer
   * does not move. */
  la s9, __stack_top
  ptr_linear 3, s9, -2, 4
  expect_misaligned "plw 12, 3, 1", s9, -2, 3025
  pget 13, 3
  addi t0, s9, -2
  check_eq a3, t0, 3028
  expect_misaligned "lw a2, -3(s9)", s9, -3, 3050
  li t0, 0x100000
  add s9, s9, t0
  expect_misaligned "lh a2, -1(s9)", s9, -1, 3053
  /* PLH at an odd Y DTCM address, [p] */
  ptr_linear 4, s2, 5, 0
  ptr_load_at plh, 4, 0, 2, 1, s2, 5, 3024

  /* store-buffer overlap: each load right behind its store */
  la s3, xst
  li t4, 0x11223344
  sw t4, 0(s3)
  li t4, 0x55667788
  sw t4, 4(s3)
  li t4, 0x99aabbcc
  sw t4, 8(s3)
  li t4, 0xddeeff00
  sw t4, 12(s3)
  /* second word covered: forwarded */
  li t4, 0xa1a2a3a4
  sw t4, 4(s3)
  lw a2, 2(s3)
  expect s3, 2, 4, 0
  check_eq a2, a0, 3030
  /* first word covered (the second forwarded too while its store waits in the buffer) */
  li t4, 0xb1b2b3b4
  sw t4, 0(s3)
  lw a2, 1(s3)
  expect s3, 1, 4, 0
  check_eq a2, a0, 3031
  /* both words covered */
  li t4, 0xc1c2c3c4
  sw t4, 8(s3)
  li t4, 0xd1d2d3d4
  sw t4, 12(s3)
  lw a2, 11(s3)
  expect s3, 11, 4, 0
  check_eq a2, a0, 3032
  /* second word partly covered: replay */
  li t4, 0xe1e2
  sh t4, 4(s3)
  lw a2, 3(s3)
  expect s3, 3, 4, 0
  check_eq a2, a0, 3033
  /* first word partly covered: replay */
  li t4, 0xf1
  sb t4, 1(s3)
  lw a2, 1(s3)
  expect s3, 1, 4, 0
  check_eq a2, a0, 3034
  /* halfword across the words, its first byte covered */
  li t4, 0x5b
  sb t4, 11(s3)
  lh a2, 11(s3)
  expect s3, 11, 2, 1
  check_eq a2, a0, 3035
  /* the stored bytes, read back once drained */
  lw a2, 0(s3)
  check a2, 0xb1b2f1b4, 3036
  lw a2, 4(s3)
  check a2, 0xa1a2e1e2, 3037
  lw a2, 8(s3)
  check a2, 0x5bc2c3c4, 3038

  /* two-tap Q15 filter y = (h0 x[n] + h1 x[n+1]) >> 15 at the odd n whose pair x[n], x[n+1]
   * lies in one row (byte address 2n = 2 mod 8): one LW per output, against two LH */
  li s4, 0x5a82          /* h0 */
  li s5, -0x2d41         /* h1 */
  li s6, 0
  addi s7, s0, 2
  addi s8, s0, 26
1:
  lw t4, 0(s7)
  slli t5, t4, 16
  srai t5, t5, 16
  srai t4, t4, 16
  mul t5, t5, s4
  mul t4, t4, s5
  add t4, t4, t5
  srai t4, t4, 15
  lh t5, 0(s7)
  lh a3, 2(s7)
  mul t5, t5, s4
  mul a3, a3, s5
  add a3, a3, t5
  srai a3, a3, 15
  beq t4, a3, 2f
  li a0, 3040
  j od_exit
2:
  add s6, s6, t4
  addi s7, s7, 8
  bgeu s8, s7, 1b
  /* the outputs' sum, from the specification's Q15 arithmetic on the bytes above */
  check s6, 0x00008ba0, 3041
  /* the same filter at every halfword address 0 .. 28 of the buffer: the LW at addresses
   * 6 mod 8 runs into the next row */
  li s6, 0
  mv s7, s0
  addi s8, s0, 28
1:
  lw t4, 0(s7)
  slli t5, t4, 16
  srai t5, t5, 16
  srai t4, t4, 16
  mul t5, t5, s4
  mul t4, t4, s5
  add t4, t4, t5
  srai t4, t4, 15
  lh t5, 0(s7)
  lh a3, 2(s7)
  mul t5, t5, s4
  mul a3, a3, s5
  add a3, a3, t5
  srai a3, a3, 15
  beq t4, a3, 2f
  li a0, 3042
  j od_exit
2:
  add s6, s6, t4
  addi s7, s7, 2
  bgeu s8, s7, 1b
  check s6, 0xffff90cf, 3043
  .option pop
  pass
