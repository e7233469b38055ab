/* Halt requests, single steps and breakpoints at a cut instruction at the top level
 * (debug-unit chapter, the halt, step and breakpoint rows of the core-side integration: a
 * CUT_PRED instruction, a 32-bit instruction under a stale BTB mark), with
 * od_dbg_check_sequence (+dbg_check=cut). Each of cut_iters rounds: in the delay loop
 * cut_delay_a the testbench writes the old code back through the AXI slave port (the words of
 * cut_fn at +4 and +8, as the program image holds them), the program calls cut_fn four times,
 * which trains the BTB on the taken C.J at halfword 3; in cut_delay_b the testbench writes the
 * new code (cut_new: a 32-bit ADDI from halfword 3 into the next line) with no FENCE.I, so
 * the BTB mark now lies inside the ADDI; the countdown at cut_trigger leads to the call that
 * meets the cut. The debugger sends a halt request a swept number of cycles after the
 * countdown starts (optionally followed by two single steps), or sets a breakpoint on the cut
 * instruction or on the one before it. Every call must return the result of its code: 9 for
 * the old, 109 for the new. */
#include "dbg_check.h"

#define CUT_ITERS 72
#define DELAY 300
#define COUNTDOWN 12

  dbgc_go_word

  .section .data
  .balign 8
  .globl cut_iters
cut_iters:
  .word CUT_ITERS
  .word 0
  /* the new words of cut_fn + 4 and cut_fn + 8 */
  .globl cut_new
cut_new:
  .option push
  .option rvc
  c.nop                       /* halfword 2 */
  .option pop
  .option push
  .option norvc
  addi a0, a0, 100            /* halfword 3 and halfword 0 of the next line */
  .option pop
  .option push
  .option rvc
  c.addi a0, 5                /* as in the old code */
  .option pop

  .text
  .option push
  .option rvc
  .balign 8
  .globl cut_fn
cut_fn:
  c.li a0, 3
  c.addi a0, 1
  c.nop
  c.j 1f                      /* halfword 3: trained taken */
  c.addi a0, 8
1:
  c.addi a0, 5
  c.jr ra
  c.nop
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  li s2, CUT_ITERS
round:
  li s3, DELAY
  .globl cut_delay_a
cut_delay_a:
  addi s3, s3, -1
  bnez s3, cut_delay_a
  li s4, 4
train:
  call cut_fn
  check a0, 9, 1
  addi s4, s4, -1
  bnez s4, train
  li s3, DELAY
  .globl cut_delay_b
cut_delay_b:
  addi s3, s3, -1
  bnez s3, cut_delay_b
  li s3, COUNTDOWN
  .globl cut_trigger
cut_trigger:
  addi s3, s3, -1
  bnez s3, cut_trigger
  call cut_fn
  check a0, 109, 2
  addi s2, s2, -1
  bnez s2, round
  .option pop
  dbgc_sync 1
  pass
