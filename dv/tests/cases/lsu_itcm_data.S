/* Data accesses to the ITCM (programmer's model, memory map): loads of every size and FLW from
 * a constant table placed in the ITCM; word, halfword and byte stores and FSW into an ITCM
 * scratch area, read back, also a load right after a store to the same word; code written by
 * the core: the first instruction of a function in the ITCM is overwritten and, after
 * FENCE.I, the call executes the new instruction. Expected values follow from the table, the
 * little-endian byte order and the instruction encodings. */
#include "od_test.h"

  .section .text
  .balign 8
itab:
  .word 0x11223344, 0x8899aabb, 0x3f800000, 0
iscratch:
  .word 0, 0, 0, 0

  .balign 4
  .option push
  .option norvc
patch_fn:
  addi a0, zero, 1           /* overwritten with addi a0, zero, 2 */
  jalr zero, 0(ra)
  .option pop

TEST_BEGIN
  .option push
  .option norvc
  la s0, itab
  lw a0, 0(s0)
  check a0, 0x11223344, 1
  lh a0, 4(s0)
  check a0, 0xffffaabb, 2
  lhu a0, 6(s0)
  check a0, 0x8899, 3
  lb a0, 7(s0)
  check a0, 0xffffff88, 4
  lbu a0, 1(s0)
  check a0, 0x33, 5
  flw fa0, 8(s0)
  fmv.x.w a0, fa0
  check a0, 0x3f800000, 6
  la s1, iscratch
  li a1, 0xcafef00d
  sw a1, 0(s1)
  lw a0, 0(s1)
  check a0, 0xcafef00d, 7
  li a1, 0x1234
  sh a1, 6(s1)
  li a1, 0x5a
  sb a1, 5(s1)
  lw a0, 4(s1)
  check a0, 0x12345a00, 8
  fsw fa0, 8(s1)
  lw a0, 8(s1)
  check a0, 0x3f800000, 9
  sb a1, 12(s1)
  lbu a0, 12(s1)
  check a0, 0x5a, 10
  /* code written by the core, seen by fetch after FENCE.I */
  call patch_fn
  check a0, 1, 11
  la s2, patch_fn
  li a1, 0x00200513          /* addi a0, zero, 2 */
  sw a1, 0(s2)
  .insn i MISC_MEM, 1, x0, x0, 0     /* FENCE.I (Zifencei is not in the -march string) */
  call patch_fn
  check a0, 2, 12
  pass
  .option pop
