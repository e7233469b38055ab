/* Misaligned data accesses. A halfword or word load whose bytes all lie in one DTCM is
 * performed at any alignment and returns the bytes at its address (LH signed, LHU zero
 * extended), inside one 8-byte row and also when it runs into the next row. Every other
 * misaligned access traps (the core does not split them): a load in the last row of the X or
 * Y DTCM that runs past the DTCM's end, and LH, LHU or LW in the ITCM, the AXI memory or the
 * peripheral region, raise cause 4; SH and SW raise cause 6 anywhere; mtval holds the address,
 * the destination register is unchanged and a trapped store writes nothing. A load the AXI
 * memory answers with an error and a halfword or byte access to the peripheral region
 * (32-bit accesses only) raise an access fault (5 or 7). The handler counts the traps; the
 * count is checked at the end. */
#include "od_test.h"

  .section .data
  .balign 8
mbuf:
  .word 0x44332211
  .word 0x88776655
  .word 0xccbbaa99
  .word 0x00ffeedd
  .word 0x040302f1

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
  /* loads inside one row of the X DTCM: the bytes at the address */
  lh a1, 1(s0)
  check a1, 0x3322, 20
  lhu a1, 3(s0)
  check a1, 0x5544, 21
  lh a1, 5(s0)
  check a1, 0x7766, 22
  lw a1, 1(s0)
  check a1, 0x55443322, 23
  lw a1, 2(s0)
  check a1, 0x66554433, 24
  lw a1, 3(s0)
  check a1, 0x77665544, 25
  lh a1, 11(s0)
  check a1, 0xffffddcc, 26
  lhu a1, 11(s0)
  check a1, 0xddcc, 27
  lw a1, 9(s0)
  check a1, 0xddccbbaa, 28
  /* loads into the next row of the X DTCM (bank 0 into bank 1, bank 1 into the next row of
   * bank 0): performed, the bytes at the address */
  lh a1, 7(s0)
  check a1, 0xffff9988, 1
  lhu a1, 7(s0)
  check a1, 0x9988, 2
  lw a1, 5(s0)
  check a1, 0x99887766, 3
  lw a1, 6(s0)
  check a1, 0xaa998877, 4
  lw a1, 7(s0)
  check a1, 0xbbaa9988, 5
  lw a1, 13(s0)
  check a1, 0xf100ffee, 17
  lh a1, 15(s0)
  check a1, 0xfffff100, 18
  /* loads in the last row of the X DTCM (it ends at the stack top) and of the Y DTCM (the
   * same size, 1 MB above) that run past the end trap; then misaligned stores trap */
  li a1, 0x5a5a5a5a
  li a2, 0x77777777
  la s0, __stack_top
  expect_trap "lh a1, -1(s0)", 4, -1, 35
  expect_trap "lhu a1, -1(s0)", 4, -1, 36
  expect_trap "lw a1, -3(s0)", 4, -3, 37
  expect_trap "lw a1, -2(s0)", 4, -2, 38
  expect_trap "lw a1, -1(s0)", 4, -1, 39
  li t0, 0x100000
  add s0, s0, t0
  expect_trap "lw a1, -3(s0)", 4, -3, 40
  expect_trap "lh a1, -1(s0)", 4, -1, 41
  check a1, 0x5a5a5a5a, 6
  la s0, mbuf
  expect_trap "sh a2, 1(s0)", 6, 1, 7
  expect_trap "sw a2, 2(s0)", 6, 2, 8
  expect_trap "sw a2, 5(s0)", 6, 5, 9
  lw a3, 0(s0)
  check a3, 0x44332211, 10
  lw a3, 4(s0)
  check a3, 0x88776655, 11
  /* misaligned loads outside the DTCMs trap: ITCM, AXI memory, peripheral region */
  li s0, 0x80000000
  expect_trap "lw a1, 2(s0)", 4, 2, 29
  expect_trap "lh a1, 1(s0)", 4, 1, 30
  li s0, 0x90000000
  expect_trap "lw a1, 1(s0)", 4, 1, 31
  expect_trap "lhu a1, 3(s0)", 4, 3, 32
  li s0, 0x80300000
  expect_trap "lw a1, 2(s0)", 4, 2, 33
  check a1, 0x5a5a5a5a, 34
  /* access faults: a load the AXI memory answers with an error, sub-word accesses to the
   * peripheral region (a store outside the TCMs is posted to AXI and does not trap) */
  li s0, 0x40000000
  expect_trap "lw a1, 0(s0)", 5, 0, 12
  li s0, 0x80300000
  expect_trap "sh a2, 8(s0)", 7, 8, 13
  expect_trap "lb a1, 0(s0)", 5, 0, 14
  check a1, 0x5a5a5a5a, 15
  lw a3, 8(s1)
  check a3, 18, 16
  .option pop
  pass
