/* Dual X/Y load (PLXY): one X word through p0..p3 into rd and one Y word through p4..p7 into
 * the register of the rs2 field, in one instruction: every pointer pair, no modify, X, Y and
 * both post-modified, modulo pointers wrapping on both sides in the same instruction, data
 * forwarded from the store buffer for X and for Y, the loaded values used by the next
 * instructions (forwarding of both destinations); misaligned halves inside their own DTCM
 * (performed at any byte offset, inside a row and into the next row, with [p] and
 * post-modify: the bytes at each address, both pointers moved); and the faults: an X pointer
 * outside the X DTCM, a Y pointer outside the Y DTCM (load access fault), a misaligned X half
 * past the end of the X DTCM, a misaligned Y half past the end of the Y DTCM, a misaligned X
 * pointer in the Y DTCM (misaligned load, X checked first; mtval the faulting half's
 * address); a faulting PLXY changes no register and no pointer. Expected values follow the
 * specification's custom-3 table and the little-endian bytes of the buffers. */
#include "od_test.h"
#include "od_dsp_asm.h"

  .section .data
  .balign 8
xbuf:
  .word 0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007
  .section .ydata, "aw"
  .balign 8
ybuf:
  .word 0x2000, 0x2001, 0x2002, 0x2003, 0x2004, 0x2005, 0x2006, 0x2007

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
  li t0, 4
  /* every pointer pair: p(x) = xbuf + 4x, p(4 + y) = ybuf + 4y */
  mv t1, s2
  mv t2, s3
  pset 0, 6
  pset 4, 7
  addi t1, t1, 4
  addi t2, t2, 4
  pset 1, 6
  pset 5, 7
  addi t1, t1, 4
  addi t2, t2, 4
  pset 2, 6
  pset 6, 7
  addi t1, t1, 4
  addi t2, t2, 4
  pset 3, 6
  pset 7, 7
  .irp xp, 0, 1, 2, 3
  .irp yp, 0, 1, 2, 3
  plxy 10, 11, \xp, \yp, 0
  add a2, a0, a1             /* both destinations forwarded */
  li a3, (0x3000 + \xp + \yp)
  bne a2, a3, fail_pairs
  .endr
  .endr
  /* post-modify: X only, Y only, both */
  .irp p, 0, 1, 2, 3, 4, 5, 6, 7
  mset \p, 5
  .endr
  plxy 10, 11, 0, 0, 1
  plxy 10, 11, 0, 0, 2
  plxy 10, 11, 0, 0, 3
  check a0, 0x1001, 1
  check a1, 0x2001, 2
  pget 10, 0
  addi a1, s2, 8
  check_eq a0, a1, 3
  pget 10, 4
  addi a1, s3, 8
  check_eq a0, a1, 4
  /* modulo on both pointers, lengths 12 (X) and 20 (Y), bases at odd word offsets; the
   * pointers wrap in the same instruction at the end of the sweep */
  addi t1, s2, 4
  addi t2, s3, 12
  li a4, 12
  li a5, 20
  li a6, 1
  pset 1, 6
  bset 1, 6
  lset 1, 14
  pmode 1, 16
  pset 6, 7
  bset 6, 7
  lset 6, 15
  pmode 6, 16
  li a3, 0
  .rept 15
  plxy 10, 11, 1, 2, 3
  add a3, a3, a0
  add a3, a3, a1
  .endr
  /* X: 5 rounds of 0x1001..0x1003; Y: 3 rounds of 0x2003..0x2007 */
  check a3, (5 * (0x1001 + 0x1002 + 0x1003) + 3 * (0x2003 + 0x2004 + 0x2005 + 0x2006 + 0x2007)), 5
  pget 10, 1
  check_eq a0, t1, 6
  pget 10, 6
  check_eq a0, t2, 7
  /* store-buffer forwarding into both halves of a dual load */
  li a1, 0x5a5a0001
  li a2, 0xa5a50002
  sw a1, 0(s2)
  sw a2, 0(s3)
  pset 0, 18
  pset 4, 19
  plxy 12, 13, 0, 0, 0
  check_eq a2, a1, 8
  li t0, 0xa5a50002
  check_eq a3, t0, 9
  sw zero, 0(s2)
  sw zero, 0(s3)
  plxy 12, 13, 0, 0, 0       /* Z(a2) from the X word, Z(a3) from the Y word */
  check_znv 1, 0, 0, 10, 12
  check_znv 1, 0, 0, 110, 13
  /* faults */
  la s4, rec_cause
  li a0, 111
  li a1, 222
  pset 0, 19                 /* X pointer in the Y DTCM: access fault at the X address */
  plxy 10, 11, 0, 0, 3
  lw t0, 0(s4)
  check t0, 5, 11
  lw t0, 4(s4)
  check_eq t0, s3, 12
  pset 0, 18
  pset 4, 18                 /* Y pointer in the X DTCM */
  plxy 10, 11, 0, 0, 3
  lw t0, 0(s4)
  check t0, 5, 13
  lw t0, 4(s4)
  check_eq t0, s2, 14
  /* misaligned halves inside their own DTCM are performed (xbuf[0] = ybuf[0] = 0 from the
   * stores above; m0 = m4 = 4). X at xbuf + 2 (inside its row), Y aligned, post-modify: */
  sw zero, 0(s4)
  addi t1, s2, 2
  addi t2, s3, 4
  pset 0, 6
  pset 4, 7
  plxy 10, 11, 0, 0, 3
  check a0, 0x10010000, 15
  check a1, 0x2001, 22
  lw t0, 0(s4)
  check t0, 0, 23
  pget 12, 0
  addi t1, s2, 6
  check_eq a2, t1, 24
  pget 12, 4
  addi t2, s3, 8
  check_eq a2, t2, 25
  /* X at xbuf + 6 and Y at ybuf + 7, both into the next row, post-modify */
  addi t2, s3, 7
  pset 4, 7
  plxy 10, 11, 0, 0, 3
  check a0, 0x10020000, 26
  check a1, 0x00200200, 27
  pget 12, 0
  addi t1, s2, 10
  check_eq a2, t1, 28
  pget 12, 4
  addi t2, s3, 11
  check_eq a2, t2, 29
  /* [p]: X at xbuf + 13 (bank 1 into the next row of bank 0), Y at ybuf + 1 (in its row) */
  addi t1, s2, 13
  addi t2, s3, 1
  pset 0, 6
  pset 4, 7
  plxy 10, 11, 0, 0, 0
  check a0, 0x04000010, 31
  check a1, 0x01000000, 32
  lw t0, 0(s4)
  check t0, 0, 33
  /* a misaligned half past the end of its DTCM traps with cause 4 (the X DTCM ends at the
   * stack top, the Y DTCM, of the same size, 1 MB above) */
  li a0, 111
  li a1, 222
  la t1, __stack_top
  addi t1, t1, -2
  pset 0, 6                  /* misaligned X past the end of the X DTCM, Y aligned */
  pset 4, 19
  plxy 10, 11, 0, 0, 3
  lw t0, 0(s4)
  check t0, 4, 34
  lw t0, 4(s4)
  check_eq t0, t1, 35
  check a0, 111, 36
  check a1, 222, 37
  pget 12, 0
  check_eq a2, t1, 38
  pget 12, 4
  check_eq a2, s3, 39
  la t1, __stack_top
  li t0, 0x100000
  add t1, t1, t0
  addi t1, t1, -1
  pset 0, 18
  pset 4, 6                  /* misaligned Y past the end of the Y DTCM, X aligned */
  plxy 10, 11, 0, 0, 3
  lw t0, 0(s4)
  check t0, 4, 16
  lw t0, 4(s4)
  check_eq t0, t1, 17
  check a0, 111, 40
  check a1, 222, 41
  pget 12, 4
  check_eq a2, t1, 42
  pget 12, 0
  check_eq a2, s2, 43
  addi t1, s3, 2
  pset 0, 6                  /* X in Y and misaligned: the misalignment is reported */
  pset 4, 19
  plxy 10, 11, 0, 0, 3
  lw t0, 0(s4)
  check t0, 4, 18
  lw t0, 4(s4)
  check_eq t0, t1, 44
  check a0, 111, 19
  check a1, 222, 20
  pget 10, 0
  check_eq a0, t1, 21
  .option pop
  pass
fail_pairs:
  fail 30
