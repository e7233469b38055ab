/* A trap from every instruction class that has one (test plan, trap by class): an illegal
 * OP encoding (funct7 2: ALU class), a misaligned word load from the ITCM (cause 4: a load
 * into the next DTCM row is performed) and a store across an 8-byte DTCM row (cause 6), a
 * write to the read-only mhartid (CSR), ECALL (SYS, cause 11), an FADD.S with the reserved
 * rounding mode 5 (FP), the reserved forms custom-0 funct3 010 sub 7 (MAC),
 * custom-1 funct3 110 sub 7 (SIMD), custom-2 funct3 010 sub 6 (branch file) and custom-3
 * funct3 101 sub 6 (pointer unit), and an AMOADD.W (opcode AMO, not in RV32IMFC: class
 * OTHER), each an illegal instruction (cause 2) unless stated; and a LUI, a JAL and a BEQ
 * cut by a hardware-loop end (LPEND0 on the second halfword of the 32-bit instruction, the
 * last of an active loop's body: DSP-extension chapter, "LPENDk inside an instruction"), each
 * raising EXC_HWLOOP_SETUP (cause 25) with mepc its pc; the handler ends the loop and returns
 * to it, and it then runs. Every other trap returns past the trapping instruction. Each trap is checked
 * by its cause and mepc and by the trap count; the reference model checks every retired
 * instruction, the trapped ones included. */
#include "od_dsp_asm.h"
#include "od_hwloop_asm.h"

  .data
  .balign 8
buf:
  .word 0x01020304, 0x05060708, 0x090a0b0c, 0x0d0e0f10

  .text
  .balign 4
handler:
  addi s9, s9, 1
  csrr s11, mcause
  csrr s10, mepc
  li t6, 25
  beq s11, t6, 1f
  addi t6, s10, 4
  csrw mepc, t6
  mret
1:
  csrw 0x806, zero             /* LPCOUNT0 = 0: the loop ends */
  mret

/* The instruction at label lbl traps with cause; n traps so far. */
.macro expect_trap lbl, cause, n, code
  check s9, \n, \code
  check s11, \cause, (\code + 1)
  la t5, \lbl
  check_eq s10, t5, (\code + 2)
.endm

/* A loop whose end, LPEND0, is the second halfword of the 32-bit instruction at lbl, the
 * last of its body, which is cut. */
.macro cut_setup lbl
  li a0, 3
  li a1, 0
  .balign 8
  nop
  lp_setup 0, 10, \lbl + 2
  addi a1, a1, 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s2, buf
  li s9, 0
  li a4, 0
  li s0, 3
  li s1, 5
  fmv.w.x fs0, s0
  fmv.w.x fs1, s1

t_alu:
  .insn r 0x33, 0, 0x02, t0, s0, s1
  expect_trap t_alu, 2, 1, 10
  la s3, t_alu
t_load:
  lw t0, 2(s3)
  expect_trap t_load, 4, 2, 20
t_store:
  sw s0, 1(s2)
  expect_trap t_store, 6, 3, 30
t_csr:
  csrw mhartid, s0
  expect_trap t_csr, 2, 4, 40
t_sys:
  ecall
  expect_trap t_sys, 11, 5, 50
t_fp:
  .insn r 0x53, 5, 0, ft0, fs0, fs1
  expect_trap t_fp, 2, 6, 60
t_mac:
  od_xr 0x0B, 2, 7, 0, 0, 0
  expect_trap t_mac, 2, 7, 70
t_simd:
  od_simd 6, 7, 5, 8, 9
  expect_trap t_simd, 2, 8, 80
t_flag:
  od_xr 0x5B, 2, 6, 1, 0, 0
  expect_trap t_flag, 2, 9, 90
t_agu:
  od_xr 0x7B, 5, 6, 5, 8, 0
  expect_trap t_agu, 2, 10, 100
t_other:
  .4byte 0x0084a2af            /* AMOADD.W t0, s0, (s1) */
  expect_trap t_other, 2, 11, 110

  li t0, 0
  cut_setup t_lui
t_lui:
  lui t0, 0x12345
  expect_trap t_lui, 25, 12, 120
  check t0, 0x12345000, 124
  cut_setup t_jal
t_jal:
  jal zero, 2f
  fail 125
2:
  expect_trap t_jal, 25, 13, 130
  cut_setup t_beq
t_beq:
  beq s0, s0, 2f
  fail 135
2:
  expect_trap t_beq, 25, 14, 140
  csrr t1, 0x806
  check t1, 0, 150
  .option pop
  pass
