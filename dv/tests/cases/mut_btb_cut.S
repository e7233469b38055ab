/* A stale BTB mark on the first half of a 32-bit instruction (timing chapter, mispredict
 * penalty): the instruction is presented cut and the back end redirects to its own pc with
 * prediction suppressed for that line, once; the mark is dropped, so the next pass costs
 * nothing extra.
 *
 * The mark comes from overlapping code in the ITCM. At line L, BEQ t2, a7 (always taken) sits
 * in halfwords 0 and 1; called at L, it trains the BTB with a taken branch whose last halfword
 * is halfword 1. Run straight through, the same bytes are ADDI t5, t2, -1978 (from L - 2, its
 * upper half is the BEQ's lower half) and ADDI t1, zero, 0x55 (from L + 2, its lower half is
 * the BEQ's upper half), so the mark falls on the first halfword of the second ADDI. Three
 * passes over the straight code between two reads of mcycle, each after a divide whose result
 * is waited for (the fetch queue is full at every start): pass 0 without the mark, pass 1 just
 * after the BEQ is trained, pass 2 without it again. The timed code holds no branch, so only
 * the mark can change its cost: pass 1 costs one redirect more than pass 2, at least
 * OD_SPEC_MISPREDICT cycles and less than two redirects (a refetched instruction may also
 * lose its pairing), and pass 0 what pass 2 costs. Every pass sets t1 and t5. */
#include "od_timing.h"

  .text
TEST_BEGIN
  .option push
  .option norvc
  li t2, 7
  li a7, 7
  li a3, 1000
  li a4, 3
  li s2, 0
1:
  li a0, 1
  bne s2, a0, 3f
  li s6, 4
2:
  jal ra, cut_line
  addi s6, s6, -1
  bnez s6, 2b
3:
  li t1, 0
  li t5, 0
  div a1, a3, a4
  add a1, a1, a1
  .balign 8
  csrr t3, mcycle  /* L - 8 */
  .half 0x0001     /* L - 4: C.NOP */
  .half 0x8f13     /* L - 2: lower half of ADDI t5, t2, -1978 */
cut_line:          /* L: BEQ t2, a7, cut_target; its upper half starts ADDI t1, zero, 0x55 */
  beq t2, a7, cut_target
  .half 0x0550     /* L + 4: upper half of ADDI t1, zero, 0x55 */
  csrr t4, mcycle  /* L + 6 */
  j 5f
  .skip cut_line + 40 - .
cut_target:        /* L + 40: the BEQ's offset 40 gives the ADDI from L + 2 rd = t1, funct3 000 */
  ret
5:
  check t1, 0x55, 1
  check t5, 7 - 1978, 2
  sub s4, t4, t3
  mv s5, s3
  mv s3, s4
  bnez s2, 4f
  mv s7, s4
4:
  addi s2, s2, 1
  li a0, 3
  bne s2, a0, 1b
  /* s7: pass 0, s5: pass 1, s3: pass 2 */
  check_eq s7, s3, 3
  sub s5, s5, s3
  li a0, OD_SPEC_MISPREDICT
  bge s5, a0, 6f
  fail 4
6:
  li a0, 2 * OD_SPEC_MISPREDICT
  blt s5, a0, 7f
  fail 5
7:
  .option pop
  pass
