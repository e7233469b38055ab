/* The EBREAK halt at the top level (debug-unit chapter, DBG_CTRL.EBREAK_HALT and the EBREAK row
 * of the core-side integration), with od_dbg_check_sequence (+dbg_check=ebreak). With
 * EBREAK_HALT set, the 32-bit EBREAK at eb_1 halts the core at its own pc with cause EBREAK and
 * takes no trap; a resume there halts again; a step executes it (the breakpoint exception: the
 * core halts at the handler with cause step); the C.EBREAK at eb_2 halts too. With EBREAK_HALT
 * cleared, eb_2 and the EBREAK at eb_3 trap as in a program. The handler logs mepc of every
 * breakpoint exception in eb_log and checks mcause 3 and mtval 0; the program checks the log:
 * eb_1 (the step), eb_2, eb_3, and no other trap. */
#include "dbg_check.h"

  dbgc_go_word

  .section .data
  .balign 8
  .globl eb_log
eb_log:
  .fill 8, 4, 0

  .text
  .balign 4
  .globl eb_handler
eb_handler:
  csrr t4, mcause
  li t5, 3
  bne t4, t5, 1f
  csrr t4, mtval
  bnez t4, 2f
  li t5, 8
  bgeu s9, t5, 3f
  csrr t4, mepc
  slli t5, s9, 2
  add t5, t5, s8
  sw t4, 0(t5)
  addi s9, s9, 1
  add t4, t4, s10             /* s10: length of the EBREAK (4 or 2) */
  csrw mepc, t4
  mret
1:
  fail 20
2:
  fail 21
3:
  fail 22

TEST_BEGIN
  la t0, eb_handler
  csrw mtvec, t0
  la s8, eb_log
  li s9, 0
  li s10, 4
  dbgc_sync 1
  .option push
  .option norvc
  .globl eb_1
eb_1:
  ebreak
  li s10, 2
  .option pop
  .option push
  .option rvc
  .globl eb_2
eb_2:
  c.ebreak
  .option pop
  .option push
  .option norvc
  li s10, 4
  .globl eb_3
eb_3:
  ebreak
  dbgc_sync 2
  .option pop
  check s9, 3, 1
  lw t0, 0(s8)
  la t1, eb_1
  check_eq t0, t1, 2
  lw t0, 4(s8)
  la t1, eb_2
  check_eq t0, t1, 3
  lw t0, 8(s8)
  la t1, eb_3
  check_eq t0, t1, 4
  pass
