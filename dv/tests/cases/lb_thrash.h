/* lb_thrash.h: lb_thrash_fn defines the function thrash, a hardware loop of three iterations
 * over a body of 40 fetch lines (more than the loop buffer holds in either configuration:
 * every set takes more of its lines than it has ways, so its fills replace every unlocked
 * line). It returns t2 = 240 and uses t1, t2 (loop count register: t1). */
#ifndef LB_THRASH_H
#define LB_THRASH_H

#include "od_hwloop_asm.h"

.macro lb_thrash_fn
  .option push
  .option norvc
  .balign 8
thrash:
  li t1, 3
  li t2, 0
  nop
  lp_setup 0, 6, .Lthrash_last\@
  .rept 79
  addi t2, t2, 1
  .endr
.Lthrash_last\@:
  addi t2, t2, 1
  ret
  .option pop
.endm

#endif
