/* A hardware-loop end inside a 32-bit instruction. LPENDk is the address of the first halfword
 * of the body's last instruction (DSP-extension chapter, LP.SETUP encoding); the front end
 * takes that instruction's length from the halfword at LPENDk and closes the line after it
 * (align-unit page):
 *   cut: LPEND0 is the upper half of a 32-bit ADDI whose bits [1:0] read 11, so the loop-end
 *     mark falls on the first halfword of the next 32-bit instruction: that instruction is cut
 *     and raises EXC_HWLOOP_SETUP (cause 25) with mtval and mepc its pc (decode and issue
 *     page); the handler ends the loop (LPCOUNT0 = 0) and returns to it, and it then runs;
 *   no cut: LPEND0 is the upper half of a 32-bit ADDI whose bits [1:0] do not read 11: the
 *     mark falls on that half, the ADDI runs whole, no instruction starts at LPEND0, so there
 *     is no back edge and no count step: the body runs once and LPCOUNT0 keeps its count.
 * Expected values follow from those rules. */
#include "od_hwloop_asm.h"

  .text
  .balign 4
handler:
  addi s8, s8, 1
  csrr s9, mcause
  csrr s10, mtval
  csrr s11, mepc
  csrw 0x806, zero             /* LPCOUNT0 = 0: the loop ends */
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  li s8, 0
  li a4, 0
  /* cut: rs1 = x14 puts 11 in bits [17:16] of the ADDI */
  li a0, 3
  li a1, 0
  .balign 8
  nop
  lp_setup 0, 10, 1f + 2
  addi a1, a1, 1
1:
  addi a1, a4, 2
cut_insn:
  addi a1, a1, 4
  check s8, 1, 1
  check s9, 25, 2
  la t0, cut_insn
  check_eq s10, t0, 3
  check_eq s11, t0, 4
  check a1, 6, 5
  csrr t1, 0x806
  check t1, 0, 6
  /* no cut: rs1 = x11 puts 01 in bits [17:16] */
  li a0, 3
  li a1, 0
  .balign 8
  nop
  lp_setup 0, 10, 2f + 2
  addi a1, a1, 1
2:
  addi a1, a1, 2
  addi a1, a1, 4
  check a1, 7, 7
  check s8, 1, 8
  csrr t1, 0x806
  check t1, 3, 9
  csrw 0x806, zero
  .option pop
  pass
