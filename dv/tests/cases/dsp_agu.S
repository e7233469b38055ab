/* Address generation: the pointer registers (PSET, MSET, BSET, LSET, PMODE, PGET) and every
 * address mode of the pointer loads and stores ([p], post-modify, pre-modify, [p + rs2]) in
 * linear, modulo and bit-reversed modes: modulo sweeps with positive and negative modifiers
 * over buffers whose base is not aligned to their length (word and halfword elements), a
 * bit-reversed sweep of eight words (wrapping to offset 0) and of seven halfwords over buffers
 * aligned to their length, modulo and bit-reversed with length 0 (linear), back-to-back
 * pointer accesses on one pointer (no stall), pointer stores
 * read back through the store buffer, a misaligned post-modified PLW that runs into the next
 * 8-byte row of the X DTCM (performed: the bytes at its address, the pointer moves), and the
 * address faults of pointer accesses: a misaligned PLW that runs past the end of the X DTCM
 * (cause 4) and a halfword pointer store to the peripheral region (cause 7), each with
 * mtval and the pointer unchanged. Expected values follow the specification's custom-3 table
 * and post/pre-modify rules. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  /* aligned to the bit-reversed buffers below (the specification's rule) */
  .balign 32
xbuf:
  .word 0x100, 0x101, 0x102, 0x103, 0x104, 0x105, 0x106, 0x107
  .word 0x108, 0x109, 0x10a, 0x10b, 0x10c, 0x10d, 0x10e, 0x10f
xout:
  .space 64
  .section .ydata, "aw"
  .balign 32
ybuf:
  .word 0x200, 0x201, 0x202, 0x203, 0x204, 0x205, 0x206, 0x207
yout:
  .space 64

  .section .bss
  .balign 4
rec_cause:
  .word 0
rec_tval:
  .word 0

  .text
  .balign 4
handler:
  la s10, rec_cause
  csrr s11, mcause
  sw s11, 0(s10)
  csrr s11, mtval
  sw s11, 4(s10)
  csrr s11, mepc
  addi s11, s11, 4
  csrw mepc, s11
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s2, xbuf
  la s3, ybuf
  la s4, xout
  /* linear: [p], post, pre, indexed */
  li t0, 4
  pset 0, 18
  mset 0, 5
  pmode 0, 0
  plw 10, 0, 0               /* [p0] = 0x100 */
  check a0, 0x100, 1
  plw 10, 0, 1               /* 0x100, p0 += 4 */
  plw 10, 0, 1               /* 0x101 */
  plw 10, 0, 2               /* p0 += 4, 0x103 */
  check a0, 0x103, 2
  li t1, 8
  plw 10, 0, 3, 6            /* [p0 + 8] = 0x105 */
  check a0, 0x105, 3
  li t1, -12
  plw 10, 0, 3, 6            /* [p0 - 12] = 0x100 */
  check a0, 0x100, 4
  pget 10, 0
  addi a1, s2, 12
  check_eq a0, a1, 5
  /* halfword loads: signed */
  li t0, 2
  pset 1, 18
  mset 1, 5
  plh 10, 1, 1               /* low half of 0x100 */
  plh 10, 1, 1               /* high half: 0 */
  plh 10, 1, 0               /* [p1]: low half of 0x101 */
  check a0, 0x101, 6
  /* pointer stores, read back by pointer loads through the store buffer */
  li t0, 4
  pset 2, 20
  mset 2, 5
  li a1, 0xa5a5a5a5
  li a2, 0xfffff00d
  psw 2, 11, 1               /* [xout] = a1, p2 += 4 */
  psw 2, 12, 0               /* [xout + 4] = a2 */
  psh 2, 11, 2               /* p2 += 4, [xout + 8] half = 0xa5a5 */
  psh 2, 12, 1               /* [xout + 8] = 0xf00d..., p2 += 4 */
  pset 3, 20
  plw 10, 3, 0
  check a0, 0xa5a5a5a5, 7
  li t1, 4
  plw 10, 3, 3, 6
  check a0, 0xfffff00d, 8
  li t1, 8
  plh 10, 3, 3, 6
  check a0, 0xfffff00d, 9
  /* modulo, word elements: base xbuf + 12 (not aligned to the length), length 20, m = 8 */
  addi t1, s2, 12
  li t2, 20
  li t0, 8
  li t3, 1
  pset 4, 6
  bset 4, 6
  lset 4, 7
  mset 4, 5
  pmode 4, 28
  li a3, 0
  .rept 10
  plw 10, 4, 1
  add a3, a3, a0
  .endr
  /* offsets 0, 8, 16, 4, 12 twice: 2 * (0x103 + 0x105 + 0x107 + 0x104 + 0x106) */
  check a3, 0xa32, 10
  pget 10, 4
  check_eq a0, t1, 11
  /* negative modifier -12: offsets 0, 8, 16, 4, 12 again, by pre-modify */
  li t0, -12
  mset 4, 5
  li a3, 0
  .rept 5
  plw 10, 4, 2
  add a3, a3, a0
  .endr
  check a3, 0x519, 12
  pget 10, 4
  check_eq a0, t1, 13
  /* modulo, halfword elements: base xbuf + 6, length 10, m = 6, stores and loads */
  addi t1, s2, 6
  li t2, 10
  li t0, 6
  pset 5, 6
  bset 5, 6
  lset 5, 7
  mset 5, 5
  pmode 5, 28
  .rept 7
  plh 10, 5, 1
  .endr
  pget 10, 5
  addi a1, s2, 8             /* 7 * 6 = 42 = 2 mod 10 */
  check_eq a0, a1, 14
  /* modulo in the Y DTCM with pointer stores: base ybuf + 4, length 12, m = -4 */
  addi t1, s3, 4
  li t2, 12
  li t0, -4
  pset 6, 6
  bset 6, 6
  lset 6, 7
  mset 6, 5
  pmode 6, 28
  li a1, 0x300
  .rept 7
  psw 6, 11, 1
  addi a1, a1, 1
  .endr
  lw a0, 4(s3)               /* offsets 0, 8, 4, 0, 8, 4, 0: last write to 0 is 0x306 */
  check a0, 0x306, 15
  lw a0, 12(s3)
  check a0, 0x304, 16
  /* bit-reversed: eight words of ybuf, length 32, m = 16: 0, 4, 2, 6, 1, 5, 3, 7 */
  li t2, 32
  li t0, 16
  li t3, 2
  pset 7, 19
  bset 7, 19
  lset 7, 7
  mset 7, 5
  pmode 7, 28
  la s5, yout
  li t0, 4
  pset 3, 21
  mset 3, 5
  pmode 3, 0
  .rept 8
  plw 10, 7, 1
  psw 3, 10, 1
  .endr
  lw a0, 4(s5)
  check a0, 0x204, 17
  lw a0, 12(s5)
  check a0, 0x206, 18
  lw a0, 24(s5)
  check a0, 0x304, 19        /* ybuf[3], written by the modulo stores above */
  pget 10, 7                 /* the carry out of the word bit is discarded: offset 0 */
  check_eq a0, s3, 20
  /* bit-reversed halfwords: base xbuf + 16, length 16, m = 8, pre-modify */
  addi t1, s2, 16
  li t2, 16
  li t0, 8
  pset 1, 6
  bset 1, 6
  lset 1, 7
  mset 1, 5
  pmode 1, 28
  .rept 7
  plh 10, 1, 2               /* offsets 8, 4, 12, 2, 10, 6, 14 */
  .endr
  pget 10, 1
  addi a1, t1, 14
  check_eq a0, a1, 21
  /* length 0: modulo and bit-reversed modes are linear */
  li t2, 0
  lset 1, 7
  pset 1, 6
  li t0, 4
  mset 1, 5
  plw 10, 1, 1
  plw 10, 1, 1
  pget 10, 1
  addi a1, t1, 8
  check_eq a0, a1, 22
  /* mode 3 is reserved and taken as linear */
  li t3, 3
  li t2, 4
  lset 1, 7
  pmode 1, 28
  plw 10, 1, 1
  pget 10, 1
  addi a1, t1, 12
  check_eq a0, a1, 23
  /* a misaligned pointer load that runs into the next 8-byte row of the X DTCM is performed:
   * bytes 6..9 of xbuf (the upper half of 0x101, the lower half of 0x102), p0 += 4, no trap */
  la t0, rec_cause
  sw zero, 0(t0)
  addi t1, s2, 6
  pset 0, 6
  li t2, 4
  mset 0, 7
  pmode 0, 0
  plw 10, 0, 1
  check a0, 0x01020000, 30
  lw a0, 0(t0)
  check a0, 0, 31
  pget 10, 0
  addi a1, t1, 4
  check_eq a0, a1, 32
  /* faults: a misaligned pointer load in the last row of the X DTCM (it ends at the stack
   * top) that runs past its end (cause 4) and a halfword pointer store to the peripheral
   * region (32-bit accesses only there: an access fault); the pointer does not move and the
   * destination is not written */
  la t1, __stack_top
  addi t1, t1, -2
  pset 0, 6
  li a0, 0x5a5a5a5a
  plw 10, 0, 1
  check a0, 0x5a5a5a5a, 33
  lw a0, 0(t0)
  check a0, 4, 24
  lw a0, 4(t0)
  check_eq a0, t1, 25
  pget 10, 0
  check_eq a0, t1, 26
  li t1, 0x80300000
  pset 0, 6
  psh 0, 11, 2
  lw a0, 0(t0)
  check a0, 7, 27
  lw a0, 4(t0)
  addi t1, t1, 4
  check_eq a0, t1, 28
  pget 10, 0
  addi t1, t1, -4
  check_eq a0, t1, 29
  .option pop
  pass
