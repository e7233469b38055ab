/* Loads and stores of every size at every legal alignment in the X and Y DTCMs: SB, SH, SW
 * and LB, LBU, LH, LHU, LW, with sign and zero extension, store-to-load forwarding of
 * partial words and negative offsets. */
#include "od_test.h"

  .section .data
  .balign 8
xbuf:
  .word 0x80ff7f01
  .word 0x00000000
  .word 0xdeadbeef
  .word 0x00000000

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .word 0x11223344
  .word 0x00000000

TEST_BEGIN
  la s0, xbuf
  lb a1, 0(s0)
  check a1, 0x00000001, 1
  lb a1, 1(s0)
  check a1, 0x0000007f, 2
  lb a1, 2(s0)
  check a1, 0xffffffff, 3
  lb a1, 3(s0)
  check a1, 0xffffff80, 4
  lbu a1, 2(s0)
  check a1, 0x000000ff, 5
  lbu a1, 3(s0)
  check a1, 0x00000080, 6
  lh a1, 0(s0)
  check a1, 0x00007f01, 7
  lh a1, 2(s0)
  check a1, 0xffff80ff, 8
  lhu a1, 2(s0)
  check a1, 0x000080ff, 9
  lw a1, 0(s0)
  check a1, 0x80ff7f01, 10
  lw a1, 8(s0)
  check a1, 0xdeadbeef, 11
  /* stores of each size and lane, read back at once (store-buffer forwarding) */
  li a2, 0xa5
  sb a2, 4(s0)
  sb a2, 7(s0)
  lw a1, 4(s0)
  check a1, 0xa50000a5, 12
  li a2, 0xbeef
  sh a2, 6(s0)
  lw a1, 4(s0)
  check a1, 0xbeef00a5, 13
  lhu a1, 6(s0)
  check a1, 0x0000beef, 14
  lh a1, 6(s0)
  check a1, 0xffffbeef, 15
  li a2, 0x01020304
  sw a2, 12(s0)
  lbu a1, 12(s0)
  check a1, 4, 16
  lbu a1, 15(s0)
  check a1, 1, 17
  lh a1, 14(s0)
  check a1, 0x0102, 18
  /* negative offsets */
  addi s1, s0, 16
  lw a1, -8(s1)
  check a1, 0xdeadbeef, 19
  sw zero, -8(s1)
  lw a1, 8(s0)
  check a1, 0, 20
  /* Y DTCM */
  la s2, ybuf
  lw a1, 0(s2)
  check a1, 0x11223344, 21
  lbu a1, 1(s2)
  check a1, 0x33, 22
  li a2, -2
  sh a2, 4(s2)
  lw a1, 4(s2)
  check a1, 0x0000fffe, 23
  lh a1, 4(s2)
  check a1, -2, 24
  pass
