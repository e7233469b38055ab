/* A stale BTB mark never changes an instruction (align-unit page, cut instructions; fetch
 * page, no_pred; timing chapter: a CUT_PRED instruction costs the 3 cycles of a mispredict).
 * Three functions are trained so that the BTB holds a taken jump at halfword 3 of a fetch
 * line; then, with no FENCE.I, the testbench rewrites their lines through the AXI slave port
 * (od_axi_patch_sequence; the slave write also invalidates any loop-buffer copy):
 *   cut_fn:  the mark now falls on the first halfword of a 32-bit ADDI that straddles into the
 *            next line: the align unit presents it cut, the back end refetches it with
 *            no_pred and the BTB entry is dropped. Timed: the first call after the rewrite
 *            costs exactly the mispredict penalty more than the second one (no mark left);
 *   mark16_fn: the mark falls on a 16-bit C.ADDI (not a branch): the prediction is resolved
 *            wrong and the ADDI runs;
 *   mark32_fn: the mark falls on the last halfword of a 32-bit ADDI that replaced a 32-bit
 *            JAL: the same.
 * Results are those of the new code. Expected values follow from the instructions and the
 * timing chapter's mispredict figure. */
#include "od_timing.h"

#define DELAY 400

  .section .data
  .balign 8
axi_patch_table:
  .word 5
  .word cut_fn, cut_new
  .word cut_fn + 4, cut_new + 4
  .word cut_fn + 8, cut_new + 8
  .word mark16_fn + 4, mark16_new + 4
  .word mark32_fn + 4, mark32_new + 4
  /* new code, laid out as the functions it replaces (8-byte aligned) */
  .balign 8
cut_new:
  .option push
  .option norvc
  addi a0, zero, 5            /* halfwords 0, 1 */
  .option pop
  .option push
  .option rvc
  c.nop                       /* halfword 2 */
  .option pop
  .option push
  .option norvc
  addi a0, a0, 20             /* halfword 3 and halfword 0 of the next line */
  .option pop
  .option push
  .option rvc
  c.addi a0, 2                /* the same as the old code from here on */
  c.jr ra
  .option pop
  .balign 8
mark16_new:
  .option push
  .option rvc
  c.li a0, 1
  c.nop
  c.nop
  c.addi a0, 7                /* halfword 3: the marked halfword */
  .option pop
  .balign 8
mark32_new:
  .option push
  .option norvc
  li a0, 1
  addi a0, a0, 30             /* halfwords 2, 3 */
  .option pop

  .text
  .option push
  .option rvc
  .balign 8
cut_fn:
  c.li a0, 1
  c.nop
  c.nop
  c.j 1f                      /* halfword 3: trained taken */
  c.addi a0, 4
1:
  c.addi a0, 2
  c.jr ra

  .balign 8
mark16_fn:
  c.li a0, 1
  c.nop
  c.nop
  c.j 2f                      /* halfword 3 */
  c.addi a0, 4
2:
  c.addi a0, 2
  c.jr ra
  .option pop

  .option push
  .option norvc
  .balign 8
mark32_fn:
  li a0, 1
  j 3f                        /* halfwords 2, 3 */
  addi a0, a0, 4
3:
  addi a0, a0, 2
  ret
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  li s2, 4
train:
  call cut_fn
  check a0, 3, 1
  call mark16_fn
  check a0, 3, 2
  call mark32_fn
  check a0, 3, 3
  addi s2, s2, -1
  bnez s2, train
axi_patch_at:
  li s3, DELAY
4:
  addi s3, s3, -1
  bnez s3, 4b
  .balign 8
  csrr s4, mcycle
  call cut_fn
  csrr s5, mcycle
  check a0, 27, 4
  .balign 8
  csrr s6, mcycle
  call cut_fn
  csrr s7, mcycle
  check a0, 27, 5
  sub s4, s5, s4
  sub s6, s7, s6
  sub s4, s4, s6
  check s4, OD_SPEC_MISPREDICT, 6
  call mark16_fn
  check a0, 14, 7
  call mark16_fn
  check a0, 14, 8
  call mark32_fn
  check a0, 37, 9
  call mark32_fn
  check a0, 37, 10
  .option pop
  pass
