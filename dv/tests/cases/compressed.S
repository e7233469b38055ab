/* Compressed instructions (C extension), written as explicit c.* forms: integer constants
 * and arithmetic, shifts, register moves, stack-pointer loads and stores, register-based
 * loads and stores, jumps, calls, and branches on zero. Mixed with 32-bit instructions so
 * that 32-bit encodings sit at halfword offsets and straddle fetch lines. */
#include "od_test.h"

  .section .data
  .balign 8
cbuf:
  .word 0x01234567
  .word 0x89abcdef

TEST_BEGIN
  .option push
  .option rvc
  c.li a0, -32
  check a0, -32, 1
  c.li a1, 31
  c.addi a1, -1
  check a1, 30, 2
  c.lui a2, 0x1f
  check a2, 0x1f000, 3
  c.lui a2, 0xfffff
  check a2, 0xfffff000, 4
  c.mv a3, a1
  c.add a3, a1
  check a3, 60, 5
  c.li a4, 7
  c.sub a3, a4
  check a3, 53, 6
  c.li a5, 12
  c.xor a5, a4
  check a5, 11, 7
  c.or a5, a4
  check a5, 15, 8
  c.and a5, a1
  check a5, 14, 9
  c.andi a5, -4
  check a5, 12, 10
  c.slli a5, 28
  check a5, 0xc0000000, 11
  c.srai a5, 4
  check a5, 0xfc000000, 12
  c.srli a5, 24
  check a5, 0xfc, 13
  /* odd halfword alignment for the 32-bit instructions that follow */
  c.nop
  addi s0, zero, 100
  c.addi s0, 5
  check s0, 105, 14
  /* stack pointer forms */
  c.addi16sp sp, -32
  c.addi4spn a0, sp, 16
  sub a1, a0, sp
  check a1, 16, 15
  li a2, 0x5a5a1234
  c.swsp a2, 8(sp)
  c.lwsp a3, 8(sp)
  check a3, 0x5a5a1234, 16
  c.addi16sp sp, 32
  /* register-based loads and stores (x8..x15) */
  la s1, cbuf
  c.lw a4, 4(s1)
  check a4, 0x89abcdef, 17
  c.sw a4, 0(s1)
  lw a5, 0(s1)
  check a5, 0x89abcdef, 18
  /* jumps */
  c.j 1f
  fail 19
1:
  c.jal 2f
3:
  j 4f
2:
  c.mv a0, ra
  la a1, 3b
  check_eq a0, a1, 20
  c.jr ra
4:
  la t0, 5f
  c.jalr t0
6:
  j 7f
5:
  la a1, 6b
  check_eq ra, a1, 21
  c.jr ra
7:
  /* branches on zero, taken and not taken */
  c.li a2, 0
  c.beqz a2, 8f
  fail 22
8:
  c.bnez a2, 9f
  c.li a3, 1
  c.bnez a3, 10f
9:
  fail 23
10:
  c.beqz a3, 9b
  .option pop
  pass
