/* Debug unit on a running program (debug-unit chapter): the testbench's debug sequence halts
 * the thread by request inside a hardware loop, reads registers and the resume pc, resumes,
 * stops at a breakpoint on the loop's last instruction, reads and writes registers, reads a
 * data word, single-steps across the loop end (the halted pc becomes the loop start, the
 * count decrements) and through the body, inspects the loop buffer twice without changing
 * it, and resumes. The program checks that the loop ran its full count and that the
 * debugger's register write arrived; every retired instruction is compared with the model,
 * which the sequence tells of the register write. The sequence starts when the program
 * defines dbg_loop_last. */
#include "od_test.h"
#include "od_hwloop_asm.h"

  .pushsection .data
  .balign 8
  .globl dbg_data
dbg_data:
  .word 0xCAFEF00D
  .word 0x12345678
  .popsection

TEST_BEGIN
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li a1, 6000
  .option push
  .option norvc
  lp_setup 0, 11, dbg_loop_last
  .globl dbg_loop_start
dbg_loop_start:
  addi s3, s3, 1
  xor s4, s4, s3
  .globl dbg_loop_last
dbg_loop_last:
  addi s5, s5, 2
  .option pop
  li t0, 6000
  check_eq s3, t0, 1
  li t0, 12000
  check_eq s5, t0, 2
  /* written by the debugger while halted at the breakpoint */
  li t0, 0x5A5A1234
  check_eq s2, t0, 3
  csrr t1, 0x806
  check t1, 0, 4
  pass
