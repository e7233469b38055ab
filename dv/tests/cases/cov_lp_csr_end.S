/* A loop-register CSR write as the last instruction of a hardware-loop body (hardware-loop
 * page: a loop-CSR write as the last instruction executes and steps the loop when it
 * commits, after its write, at W). The body of loop 0 (count 4) ends with a write of
 * LPSTART1, which leaves loop 0 unchanged: the body must run 4 times (a1 = 4, a2 = 4 * 3),
 * LPCOUNT0 must read 0 after it and LPSTART1 the value written. */
#include "od_hwloop_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  li a0, 4
  li a1, 0
  li a2, 0
  la t0, 0x80000100
  .balign 8
  nop
  lp_setup 0, 10, 1f
  addi a1, a1, 1
  addi a2, a2, 3
1:
  csrw 0x808, t0               /* LPSTART1 */
  check a1, 4, 1
  check a2, 12, 2
  csrr t1, 0x806
  check t1, 0, 3
  csrr t1, 0x808
  check_eq t1, t0, 4
  .option pop
  pass
