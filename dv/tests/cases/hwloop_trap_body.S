/* Exceptions inside a hardware-loop body are precise (DSP-extension chapter, "exception inside
 * the body"): an ECALL in the body traps in every iteration and MRET resumes the loop; a
 * faulting last instruction does not commit, so the count is not decremented: the handler
 * returns past it, leaving the loop active, and software ends it with a write of 0. The
 * faulting last instruction is a word load: aligned in the first iteration (performed), in
 * the second one two bytes higher, where it runs past the end of the Y DTCM (a misaligned
 * load past a DTCM's end traps with cause 4, mtval its address) and leaves its destination
 * unchanged. */
#include "od_hwloop_asm.h"

  .text
  .balign 4
handler:
  addi s8, s8, 1
  csrr s9, mcause
  csrr s10, mtval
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

  /* misaligned load as the last instruction, in the second iteration: it runs past the end
   * of the Y DTCM, so it traps (a misaligned load whose bytes all lie in a DTCM would be
   * performed). The Y DTCM ends 1 MB above the X DTCM's end, the stack top; its last word
   * is written first. */
  la s1, __stack_top
  li t0, 0x100000
  add s1, s1, t0
  addi s1, s1, -4
  li t0, 0x12345678
  sw t0, 0(s1)
  li t3, 0
  li a0, 3
  li s2, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  slli t1, s2, 1
  addi t1, t1, -2            /* the last word in the first iteration, 2 bytes up next */
  add t2, s1, t1
1:
  lw t3, 0(t2)
  check s2, 2, 5
  check s8, 5, 6
  check s9, 4, 7
  csrr t0, 0x806
  check t0, 2, 8
  csrw 0x806, zero
  check t3, 0x12345678, 9
  addi t0, s1, 2
  check_eq s10, t0, 10
  .option pop
  pass
