/* A hardware-loop end inside a 32-bit instruction. LPENDk is the address of the first halfword
 * of the body's last instruction (DSP-extension chapter, LP.SETUP encoding); a 32-bit
 * instruction of an active loop whose second halfword is LPENDk raises EXC_HWLOOP_SETUP
 * (cause 25) at its own pc with mtval its pc (programmer's model, trap causes; DSP-extension
 * chapter, "LPENDk inside an instruction"), whatever its upper half reads as:
 *   upper half reading as a 32-bit start: LPEND0 is the upper half of a 32-bit ADDI whose
 *     bits [17:16] read 11 (rs1 = x14), so a front end that took the last instruction's
 *     length from the halfword at LPEND0 would put the loop end on the next instruction;
 *   upper half reading as a 16-bit instruction: LPEND0 is the upper half of a 32-bit ADDI
 *     whose bits [17:16] read 01 (rs1 = x11), so such a front end would find no instruction
 *     start at LPEND0 and take no back edge.
 * In both the ADDI traps before it does anything, with the loop active (no step); the handler
 * ends the loop (LPCOUNT0 = 0) and returns to it, and it then runs. Expected values follow. */
#include "od_hwloop_asm.h"

  .text
  .balign 4
handler:
  addi s8, s8, 1
  csrr s9, mcause
  csrr s10, mtval
  csrr s11, mepc
  csrr s7, 0x806               /* LPCOUNT0 at the trap: 3, no step */
  csrw 0x806, zero             /* LPCOUNT0 = 0: the loop ends */
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  li s8, 0
  li a4, 0
  /* rs1 = x14 puts 11 in bits [17:16] of the ADDI */
  li a0, 3
  li a1, 0
  .balign 8
  nop
  lp_setup 0, 10, 1f + 2
  addi a1, a1, 1
1:
  addi a1, a4, 2
  addi a1, a1, 4
  check s8, 1, 1
  check s9, 25, 2
  la t0, 1b
  check_eq s10, t0, 3
  check_eq s11, t0, 4
  check a1, 6, 5
  csrr t1, 0x806
  check t1, 0, 6
  check s7, 3, 10
  /* rs1 = x11 puts 01 in bits [17:16] */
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
  check s8, 2, 8
  csrr t1, 0x806
  check t1, 0, 9
  check s9, 25, 11
  la t0, 2b
  check_eq s10, t0, 12
  check_eq s11, t0, 13
  check s7, 3, 14
  .option pop
  pass
