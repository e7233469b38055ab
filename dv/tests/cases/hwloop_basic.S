/* Hardware loops: nested loops, a body of one instruction, bodies ending on a 16-bit
 * instruction at every halfword of a fetch line, a 32-bit last instruction that straddles two
 * fetch lines, and nested loops sharing their last instruction (DSP-extension chapter,
 * "Defined behaviour"). Every retired instruction is compared with the reference model; the
 * program checks the resulting counts itself too. */
#include "od_hwloop_asm.h"

TEST_BEGIN
  /* outer 3 x inner 5 */
  li a0, 3
  li s2, 0
  li s3, 0
  li s4, 0
  lp_setup 1, 10, 1f
  li a1, 5
  lp_setup 0, 11, 2f
  addi s2, s2, 1
2:
  add s3, s3, s2
1:
  addi s4, s4, 1
  check s2, 15, 1
  check s3, 120, 2
  check s4, 3, 3
  csrr t0, 0x806
  check t0, 0, 4
  csrr t0, 0x80A
  check t0, 0, 5

  /* one-instruction bodies (n = 2) at each halfword of a line, 32-bit and 16-bit */
  .option push
  .option norvc
  .balign 8
  li a0, 7
  li s2, 0
  lp_setup 0, 10, 3f
3:
  addi s2, s2, 1
  check s2, 7, 6
  .balign 8
  nop
  li a0, 9
  lp_setup 0, 10, 3f
3:
  addi s2, s2, 2
  check s2, 25, 7
  .option pop
  .option push
  .option rvc
  .balign 8
  li a0, 6
  li s2, 0
  c.nop
  lp_setup 0, 10, 3f
3:
  c.addi s2, 3
  check s2, 18, 8
  .balign 8
  li a0, 5
  li s2, 0
  lp_setup 0, 10, 3f
3:
  c.addi s2, 1
  check s2, 5, 9

  /* 16-bit last instruction at halfwords 0..3 of its line */
  .irp pad, 0, 1, 2, 3
  .balign 8
  li a0, 4
  li s2, 0
  li s3, 0
  lp_setup 0, 10, 4f
  addi s3, s3, 3
  .rept \pad
  c.nop
  .endr
4:
  c.addi s2, 1
  check s2, 4, 10
  check s3, 12, 11
  .endr

  /* 32-bit last instruction straddling two fetch lines (halfword 3) */
  .balign 8
  li a0, 6
  li s2, 0
  lp_setup 0, 10, 5f          /* halfwords 2..3; the body starts on the next line */
  c.addi s3, 1
  c.nop
  c.nop
5:
  addi s2, s2, 5
  check s2, 30, 12
  .option pop

  /* nested loops sharing their last instruction: outer 3 x inner 4 */
  li a0, 3
  li s2, 0
  li s3, 0
  lp_setup 1, 10, 6f
  li a1, 4
  addi s3, s3, 1
  lp_setup 0, 11, 6f
  addi s2, s2, 1
6:
  addi s4, s4, 1
  check s2, 12, 13
  check s3, 3, 14
  csrr t0, 0x806
  check t0, 0, 15
  csrr t0, 0x80A
  check t0, 0, 16
  pass
