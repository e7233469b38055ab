/* F extension: FLW and FSW at addresses that are not 4-byte aligned follow LW and SW: an FLW
 * whose bytes all lie in one DTCM is performed, also when it runs into the next 8-byte row,
 * and returns the bytes at its address; an FLW that runs past the end of a DTCM, a misaligned
 * FLW in the ITCM and every misaligned FSW trap (load address misaligned, cause 4; store
 * address misaligned, cause 6; mtval the address) and change no register or memory. The
 * handler records mcause and mtval and returns past the 32-bit instruction. */
#include "od_fp_test.h"

  .data
  .balign 8
buf:
  .word 0x3f800000, 0x40000000, 0xcafef00d, 0x00000000

  .text
  .balign 4
handler:
  csrr s10, mcause
  csrr s11, mtval
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

TEST_BEGIN
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, buf
  /* into the next row: bytes 6..9 of buf, no trap */
  li s10, 0
  fset f12, 0x55555555
  flw f12, 6(s0)
  check s10, 0, 1
  fcheck f12, 0xf00d4000, 8
  /* past the end of the Y DTCM (1 MB above the X DTCM's end, the stack top) */
  la s1, __stack_top
  li t0, 0x100000
  add s1, s1, t0
  fset f12, 0x55555555
  flw f12, -2(s1)
  check s10, 4, 9
  addi a1, s1, -2
  check_eq s11, a1, 2
  fcheck f12, 0x55555555, 3
  /* misaligned in the ITCM */
  li s10, 0
  la s1, handler
  flw f12, 2(s1)
  check s10, 4, 10
  addi a1, s1, 2
  check_eq s11, a1, 11
  fcheck f12, 0x55555555, 12
  li s10, 0
  fsw f12, 9(s0)
  check s10, 6, 4
  addi a1, s0, 9
  check_eq s11, a1, 5
  lw a1, 8(s0)
  check a1, 0xcafef00d, 6
  /* An aligned access right after a trapped one works */
  flw f13, 4(s0)
  fcheck f13, F_TWO, 7
  pass
