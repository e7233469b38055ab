/* Illegal LP.SETUP (DSP-extension chapter, set-up rules as the reference model checks them):
 * a count of 0, an end offset n below 2 (n = 1 and n = 0), and loop 0 set up while loop 1 is
 * active outside loop 1's body each raise EXC_HWLOOP_SETUP (cause 25, mtval 0) and write no
 * loop register. The handler counts the traps and returns past the LP.SETUP. A predicated-off
 * LP.SETUP with a count of 0 does not trap. */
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
  la t0, handler
  csrw mtvec, t0
  li s8, 0
  /* count 0 */
  li a0, 0
  lp_setup 0, 10, 1f
  nop
1:
  nop
  check s8, 1, 1
  check s9, 25, 2
  check s10, 0, 3
  csrr t0, 0x806
  check t0, 0, 4
  csrr t0, 0x805
  check t0, 0, 5
  /* n = 1 and n = 0 */
  li a0, 3
  lp_setup_n 1, 10, 1
  check s8, 2, 6
  check s9, 25, 7
  lp_setup_n 0, 10, 0
  check s8, 3, 8
  csrr t0, 0x80A
  check t0, 0, 9
  /* loop 0 outside the body of an active loop 1 */
  li a0, 5
  lp_setup 1, 10, 1f
  nop
  j 2f
1:
  nop
2:
  csrr t0, 0x80A
  check t0, 5, 10
  li a1, 2
  lp_setup 0, 11, 3f
  nop
3:
  nop
  check s8, 4, 11
  check s9, 25, 12
  csrr t0, 0x806
  check t0, 0, 13
  csrw 0x80A, zero
  /* predicated off (static flag f0 clear): no trap, no change */
  li a0, 0
  lp_setup 0, 10, 4f, 1
  nop
4:
  nop
  check s8, 4, 14
  /* a legal set-up after the traps */
  li a0, 3
  li s2, 0
  lp_setup 0, 10, 5f
5:
  addi s2, s2, 1
  check s2, 3, 15
  pass
