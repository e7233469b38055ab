/* Data accesses to the ITCM (programmer's model: loads and stores of any size, aligned,
 * performed at W; fetch sees a stored word after a later FENCE.I):
 *   1. a constant table in the ITCM read by PLW through a modulo pointer (two passes over four
 *      words with post-modify, the pointer wrapping to the base), PLH with pre-modify and FLW;
 *   2. a function of mixed 16-bit and 32-bit instructions (a loop and a call back into other
 *      ITCM code) copied from where it was linked into a free ITCM area: its first half by SH
 *      of each halfword, its second half by PSW with post-modify of a pointer, with SB bytes
 *      in between; after FENCE.I the copy is called and must return what the original returns
 *      for the same argument (the original is the reference).
 * Expected values follow from the table and from the original function. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define COPY_BYTES 64

  .text
  .balign 8
itab:
  .word 0x11110000, 0x22220001, 0x33330002, 0x44440003
ftab:
  .word 0x40490fdb                   /* pi in single precision */
  .balign 8
/* a0 = a0 * 7 + sum of 1..a0 + helper(a0); 16-bit and 32-bit instructions, position independent
 * except for the call through s9 */
src_fn:
  .option push
  .option rvc
  c.mv a1, a0
  c.li a2, 0
1:
  c.add a2, a1
  c.addi a1, -1
  c.bnez a1, 1b
  .option norvc
  slli a3, a0, 3
  sub a3, a3, a0
  add a2, a2, a3
  .option rvc
  c.mv a4, ra
  c.jalr s9
  c.add a0, a2
  c.mv ra, a4
  c.jr ra
  .option pop
src_end:
  .balign 8
/* a0 = a0 xor 0x5a0 */
helper:
  xori a0, a0, 0x5a0
  ret
  .balign 8
code_area:
  .space COPY_BYTES

TEST_BEGIN
  .option push
  .option norvc
  /* 1. the table: modulo pointer over four words, two passes; PLH pre-modify; FLW */
  la t0, itab
  pset 0, 5
  bset 0, 5
  li t1, 16
  lset 0, 6
  li t1, 4
  mset 0, 6
  li t1, 1
  pmode 0, 6
  li s2, 0
  li s3, 8
2:
  plw 12, 0, 1                       /* a2 = [p0], p0 += 4 modulo 16 */
  add s2, s2, a2
  addi s3, s3, -1
  bnez s3, 2b
  li t2, 2 * (0x11110000 + 0x22220001 + 0x33330002 + 0x44440003)
  check_eq s2, t2, 1
  pget 13, 0
  la t0, itab
  check_eq a3, t0, 2
  li t1, 2
  mset 1, 6
  pset 1, 5
  pmode 1, 0
  plh 12, 1, 2                       /* p1 += 2, then [p1]: the upper half of word 0 */
  check a2, 0x1111, 3
  plh 12, 1, 2
  check a2, 1, 4
  la t0, ftab
  flw fa0, 0(t0)
  fmv.x.w a2, fa0
  check a2, 0x40490fdb, 5
  /* 2. copy src_fn into code_area: halfwords, then bytes, then words through p2 */
  la t0, src_fn
  la t1, code_area
  li t2, 8
3:
  lhu t3, 0(t0)
  sh t3, 0(t1)
  addi t0, t0, 2
  addi t1, t1, 2
  addi t2, t2, -1
  bnez t2, 3b
  lbu t3, 0(t0)
  sb t3, 0(t1)
  lbu t3, 1(t0)
  sb t3, 1(t1)
  lbu t3, 2(t0)
  sb t3, 2(t1)
  lbu t3, 3(t0)
  sb t3, 3(t1)
  addi t0, t0, 4
  addi t1, t1, 4
  li t3, 4
  mset 2, 28
  pset 2, 6
  pmode 2, 0
  la t2, src_end
4:
  lw t3, 0(t0)
  psw 2, 28, 1
  addi t0, t0, 4
  bltu t0, t2, 4b
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I */
  la s9, helper
  li a0, 10
  call src_fn
  mv s4, a0
  li a0, 10
  la t0, code_area
  jalr t0
  check_eq a0, s4, 6
  li a0, (10 ^ 0x5a0) + 55 + 70
  check_eq s4, a0, 7
  li a0, 3
  la t0, code_area
  jalr t0
  check a0, (3 ^ 0x5a0) + 6 + 21, 8
  .option pop
  pass
