/* od_test.h: assembly helpers of the directed test programs.
 *
 * A test is a function main called by the start-up code; it ends with TEST_PASS or a failed
 * check, which jump to od_exit with the result code in a0 (0 pass, otherwise the number of
 * the failed check). Checks use t6 as scratch.
 */
#ifndef OD_TEST_H
#define OD_TEST_H

#include "od_csr.h"

/* Fails with code unless reg == val. */
.macro check reg, val, code
  li t6, \val
  beq \reg, t6, .Lcheck_ok\@
  li a0, \code
  j od_exit
.Lcheck_ok\@:
.endm

/* Fails with code unless reg_a == reg_b. */
.macro check_eq reg_a, reg_b, code
  beq \reg_a, \reg_b, .Lcheck_eq_ok\@
  li a0, \code
  j od_exit
.Lcheck_eq_ok\@:
.endm

/* Fails with code unconditionally. */
.macro fail code
  li a0, \code
  j od_exit
.endm

.macro pass
  li a0, 0
  j od_exit
.endm

#define TEST_BEGIN \
  .text;           \
  .globl main;     \
  .balign 4;       \
main:

#endif
