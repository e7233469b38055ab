/* Loads, stores and instruction fetch through the AXI master port, into the memory the
 * testbench places behind it (section .axidata). Word, halfword and byte loads (signed and
 * unsigned) of initialized data; stores of every size read back, including a load right after
 * a store to the same word; a function linked into .axidata and called there; a function
 * copied at run time from the X DTCM into .axidata, made visible to fetch with FENCE.I and called
 * (a loop with a backward branch, compressed instructions, a load and a call back into the
 * ITCM); a mixed loop of AXI and DTCM accesses. Every value is checked by the program. */
#include "od_test.h"

  .section .axidata, "awx"
  .balign 8
axi_words:
  .word 0x11223344
  .word 0x8899aabb
  .word 0xfedcba98
  .word 0x01234567
axi_buf:
  .space 32
  .balign 8
/* A function linked into the AXI memory: a0 = a0 * 3 + axi_words[0]. */
axi_static_fn:
  slli t0, a0, 1
  add a0, a0, t0
  la t1, axi_words
  lw t1, 0(t1)
  add a0, a0, t1
  ret
  .balign 8
axi_code:
  .space 128

  .section .data
  .balign 4
dtcm_buf:
  .space 64

  /* The source of the copied function lies in the X DTCM (data reads of the ITCM fault). */
  .balign 4
/* Copied into axi_code: a0 = sum of 1..a0 plus itcm_helper(a0); position independent except
 * for the absolute call to itcm_helper (through a register). */
func_src:
  addi sp, sp, -16
  sw ra, 12(sp)
  sw s0, 8(sp)
  mv s0, a0
  li t0, 0
1:
  c.add t0, a0
  c.addi a0, -1
  bnez a0, 1b
  sw t0, 4(sp)
  mv a0, s0
  lui t1, %hi(itcm_helper)
  addi t1, t1, %lo(itcm_helper)
  jalr t1
  lw t0, 4(sp)
  add a0, a0, t0
  lw s0, 8(sp)
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
func_src_end:

  .text
  .balign 4

/* a0 = a0 ^ 0x5a0 */
itcm_helper:
  xori a0, a0, 0x5a0
  ret

TEST_BEGIN
  addi sp, sp, -16
  sw ra, 12(sp)
  la s0, axi_words
  /* words */
  lw a1, 0(s0)
  check a1, 0x11223344, 1
  lw a1, 4(s0)
  check a1, 0x8899aabb, 2
  lw a1, 12(s0)
  check a1, 0x01234567, 3
  /* halfwords and bytes */
  lh a1, 4(s0)
  check a1, 0xffffaabb, 4
  lhu a1, 6(s0)
  check a1, 0x8899, 5
  lb a1, 7(s0)
  check a1, 0xffffff88, 6
  lbu a1, 9(s0)
  check a1, 0xba, 7
  lb a1, 0(s0)
  check a1, 0x44, 8
  /* stores of every size, read back */
  la s1, axi_buf
  li a2, 0xcafef00d
  sw a2, 0(s1)
  lw a1, 0(s1)
  check a1, 0xcafef00d, 9
  li a2, 0x1234
  sh a2, 2(s1)
  lw a1, 0(s1)
  check a1, 0x1234f00d, 10
  li a2, 0x99
  sb a2, 1(s1)
  lw a1, 0(s1)
  check a1, 0x123499 << 8 | 0x0d, 11
  li a2, 0x76543210
  sw a2, 12(s1)
  sw a2, 8(s1)
  lhu a1, 14(s1)
  check a1, 0x7654, 12
  lbu a1, 8(s1)
  check a1, 0x10, 13
  /* a linked function in the AXI memory */
  li a0, 5
  call axi_static_fn
  check a0, 0x11223344 + 15, 14
  /* copy func_src into axi_code, FENCE.I, call it */
  la t0, func_src
  la t1, func_src_end
  la t2, axi_code
2:
  lhu t3, 0(t0)
  sh t3, 0(t2)
  addi t0, t0, 2
  addi t2, t2, 2
  bltu t0, t1, 2b
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I (Zifencei is not in the -march string) */
  li a0, 10
  la t0, axi_code
  jalr t0
  check a0, (10 ^ 0x5a0) + 55, 15
  li a0, 3
  la t0, axi_code
  jalr t0
  check a0, (3 ^ 0x5a0) + 6, 16
  /* mixed AXI and DTCM accesses in a loop */
  la s1, axi_buf
  la s2, dtcm_buf
  li s3, 8
  li a3, 0
3:
  slli t0, s3, 2
  add t1, s1, t0
  add t2, s2, t0
  addi t1, t1, -4
  addi t2, t2, -4
  sw s3, 0(t1)
  mul t3, s3, s3
  sw t3, 0(t2)
  lw t4, 0(t1)
  lw t5, 0(t2)
  add a3, a3, t4
  add a3, a3, t5
  addi s3, s3, -1
  bnez s3, 3b
  /* sum of 1..8 plus sum of squares 1..8 */
  check a3, 36 + 204, 17
  lw a1, 28(s1)
  check a1, 8, 18
  lw ra, 12(sp)
  addi sp, sp, 16
  pass
