/* Injected writes of the loop registers into a running hardware loop (+dbg_check=lp_inject,
 * od_dbg_check_lp_inject; debug-unit chapter, "Instruction injection": an injected
 * instruction's CSR writes take effect as in a program, loop CSRs among them, and it takes no
 * hardware-loop step; registers chapter, LPSTARTk, LPENDk, LPCOUNTk: iterations left including
 * the current one). Loop 0 runs LP_COUNT iterations of a nine-instruction body whose last
 * instruction counts the iterations in s2. The debugger halts the core inside the loop, writes
 * and reads back every loop register through DBG_ACMD space 2, leaves LPCOUNT0 = 3 and s2 = 0,
 * and resumes: the loop must end after exactly three more loop ends, each of which retires
 * the body's last instruction once (s2 = 3, code 1), with LPCOUNT0 = 0 after it (code 2).
 * The debugger leaves LPSTART1 = LP1_START, LPEND1 = LP1_END, LPCOUNT1 = 0 (loop 1 inactive)
 * and mscratch = MSCRATCH, which the program reads after the resume (codes 3 to 6). */
#include "od_test.h"
#include "od_hwloop_asm.h"

#define X_T3 28
#define LP_COUNT 400000
/* the values the debugger writes (od_dbg_check_lp_inject) */
#define LP1_START 0x80000040
#define LP1_END   0x80000080
#define MSCRATCH  0x5A5AC3C3

TEST_BEGIN
  .option push
  .option norvc
  li s2, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li t3, LP_COUNT
  lp_setup 0, X_T3, lp_last
  .globl lp_body
lp_body:
  addi a1, a1, 1
  xor a2, a2, a1
  addi a3, a3, 3
  add a4, a4, a3
  slli a5, a1, 2
  sub a2, a2, a5
  or a4, a4, a1
  addi a3, a3, -1
  .globl lp_last
lp_last:
  addi s2, s2, 1
  check s2, 3, 1
  csrr t0, OD_CSR_LPCOUNT0
  check t0, 0, 2
  csrr t0, OD_CSR_LPSTART1
  check t0, LP1_START, 3
  csrr t0, OD_CSR_LPEND1
  check t0, LP1_END, 4
  csrr t0, OD_CSR_LPCOUNT1
  check t0, 0, 5
  csrr t0, mscratch
  check t0, MSCRATCH, 6
  .option pop
  pass
