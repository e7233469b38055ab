/* Loop CSRs (DSP-extension chapter: CSR read and write of a loop register). Inside the body
 * LPCOUNT0 reads the iterations left including the current one (N first, 1 last), LPSTART0
 * and LPEND0 the set-up addresses; reads of loop 1 inside a nested body likewise. A write of 0
 * to LPCOUNT0 inside the body ends the loop after that iteration; writes of LPSTART0, LPEND0
 * and LPCOUNT0 set up a loop without LP.SETUP (as software restores a saved loop); LBCTL reads
 * back LOCK, with LOCKED = 1 for the reading instruction's own line (registers chapter);
 * clearing LOCK leaves the lines locked (LOCKED non-zero) and UNLOCK_ALL unlocks them. */
#include "od_hwloop_asm.h"

  .data
  .balign 4
buf:
  .space 64

  .text
TEST_BEGIN
  /* LPCOUNT0 in every iteration */
  la s1, buf
  li a0, 5
  lp_setup 0, 10, 1f
lp_body0:
  csrr t0, 0x806
  sw t0, 0(s1)
lp_last0:
1:
  addi s1, s1, 4
  la s1, buf
  lw t0, 0(s1)
  check t0, 5, 1
  lw t0, 4(s1)
  check t0, 4, 2
  lw t0, 16(s1)
  check t0, 1, 3
  csrr t0, 0x804
  la t1, lp_body0
  check_eq t0, t1, 4
  csrr t0, 0x805
  la t1, lp_last0
  check_eq t0, t1, 5

  /* loop 1 registers read inside a nested body */
  li a0, 3
  li s2, 0
  lp_setup 1, 10, 1f
  li a1, 2
  lp_setup 0, 11, 2f
  csrr t0, 0x80A
  add s2, s2, t0
2:
  nop
1:
  nop
  check s2, 12, 6            /* (3 + 2 + 1) * 2 */

  /* writing 0 to LPCOUNT0 ends the loop */
  li a0, 100
  li s2, 0
  lp_setup 0, 10, 1f
  addi s2, s2, 1
  li t0, 7
  bne s2, t0, 3f
  csrw 0x806, zero
3:
  nop
1:
  nop
  check s2, 7, 7

  /* a loop set up by CSR writes, entered by falling into its body */
  la t0, 4f
  csrw 0x804, t0
  la t0, 5f
  csrw 0x805, t0
  li t0, 4
  li s2, 0
  csrw 0x806, t0
4:
  addi s2, s2, 1
5:
  nop
  check s2, 4, 8
  csrr t0, 0x806
  check t0, 0, 9

  /* LBCTL */
  li t0, 1
  csrw 0x80C, t0
  csrr t1, 0x80C
  check t1, 0x00010001, 10
  /* LOCK off keeps the locked lines locked: LOCKED stays non-zero, every other bit reads 0 */
  csrw 0x80C, zero
  csrr t1, 0x80C
  li t2, 0xFF00FFFF
  and t2, t1, t2
  check t2, 0, 11
  srli t1, t1, 16
  andi t1, t1, 0xFF
  beqz t1, 6f
  /* UNLOCK_ALL unlocks every line: LBCTL reads 0 */
  li t0, 2
  csrw 0x80C, t0
  csrr t1, 0x80C
  check t1, 0, 12
  pass
6:
  li a0, 13
  j od_exit
