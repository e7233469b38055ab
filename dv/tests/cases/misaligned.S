/* Misaligned data accesses trap (the core does not split them): LH and LHU at odd
 * addresses and LW at addresses 1, 2 and 3 modulo 4 raise cause 4, SH and SW raise cause 6,
 * mtval holds the address, the destination register is unchanged and a trapped store writes
 * nothing. A load the AXI memory answers with an error and a halfword or byte access to the
 * peripheral region (32-bit accesses only) raise an access fault (5 or 7). */
#include "od_test.h"

  .section .data
  .balign 8
mbuf:
  .word 0x11111111
  .word 0x22222222

  .section .bss
  .balign 4
rec:
  .space 12

  .text
  .balign 4
handler:
  la t1, rec
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  lw t0, 8(t1)
  addi t0, t0, 1
  sw t0, 8(t1)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

/* Runs "insn" that must trap with cause and mtval = base + off. */
.macro expect_trap insn, cause, off, code
  \insn
  lw t2, 0(s1)
  check t2, \cause, \code
  lw t2, 4(s1)
  addi t3, s0, \off
  check_eq t2, t3, \code + 100
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, mbuf
  la s1, rec
  li a1, 0x5a5a5a5a
  li a2, 0x77777777
  expect_trap "lh a1, 1(s0)", 4, 1, 1
  expect_trap "lhu a1, 3(s0)", 4, 3, 2
  expect_trap "lw a1, 1(s0)", 4, 1, 3
  expect_trap "lw a1, 2(s0)", 4, 2, 4
  expect_trap "lw a1, 3(s0)", 4, 3, 5
  check a1, 0x5a5a5a5a, 6
  expect_trap "sh a2, 1(s0)", 6, 1, 7
  expect_trap "sw a2, 2(s0)", 6, 2, 8
  expect_trap "sw a2, 5(s0)", 6, 5, 9
  lw a3, 0(s0)
  check a3, 0x11111111, 10
  lw a3, 4(s0)
  check a3, 0x22222222, 11
  /* access faults: a load the AXI memory answers with an error, sub-word accesses to the
   * peripheral region (a store outside the TCMs is posted to AXI and does not trap) */
  li s0, 0x40000000
  expect_trap "lw a1, 0(s0)", 5, 0, 12
  li s0, 0x80300000
  expect_trap "sh a2, 8(s0)", 7, 8, 13
  expect_trap "lb a1, 0(s0)", 5, 0, 14
  check a1, 0x5a5a5a5a, 15
  lw a3, 8(s1)
  check a3, 11, 16
  .option pop
  pass
