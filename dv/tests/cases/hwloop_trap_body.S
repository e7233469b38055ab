/* Exceptions inside a hardware-loop body are precise (DSP-extension chapter, "exception inside
 * the body"): an ECALL in the body traps in every iteration and MRET resumes the loop; a
 * faulting last instruction does not commit, so the count is not decremented: the handler
 * returns past it, leaving the loop active, and software ends it with a write of 0. */
#include "od_hwloop_asm.h"

  .text
  .balign 4
handler:
  addi s8, s8, 1
  csrr s9, mcause
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  li s8, 0
  li a0, 4
  li s2, 0
  li s3, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  ecall
1:
  addi s3, s3, 1
  check s2, 4, 1
  check s3, 4, 2
  check s8, 4, 3
  check s9, 11, 4

  /* misaligned load as the last instruction, in the second iteration: it runs into the
   * next 8-byte row of the DTCM, so it traps (one inside a row would be performed) */
  la s1, word + 4
  li a0, 3
  li s2, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  slli t1, s2, 1
  addi t1, t1, -2            /* word + 4 in the first iteration, word + 6 in the second */
  add t2, s1, t1
1:
  lw t3, 0(t2)
  check s2, 2, 5
  check s8, 5, 6
  check s9, 4, 7
  csrr t0, 0x806
  check t0, 2, 8
  csrw 0x806, zero
  .option pop
  pass

  .data
  .balign 8
word:
  .word 0x12345678
  .word 0
