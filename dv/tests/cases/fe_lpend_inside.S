/* A hardware-loop end on the second halfword of a 32-bit instruction (programmer's model,
 * trap causes: EXC_HWLOOP_SETUP, cause 25, mtval the instruction's pc; DSP-extension chapter,
 * "LPENDk inside an instruction"; README, front end: a loop-end mark inside
 * a 32-bit instruction is the loop set-up exception). LPENDk names the first halfword of the
 * body's last instruction; when it is the second halfword of a 32-bit instruction of an active
 * loop, that instruction takes the exception at its own pc: nothing of it is done, no loop
 * steps and nothing after it retires before the handler.
 *
 * Each case: li x5, 3; at pc A LP.SETUP k, x5, n = 7 (LPENDk = A + 14, LPSTARTk = A + 4);
 * the body is three 32-bit `addi x13, x13, 1` at A + 4, A + 8 and A + 12, so LPENDk is the
 * second halfword of the instruction at A + 12. Expected: the first two ADDIs retire
 * (x13 = 2), the one at A + 12 traps with mcause 25, mepc = mtval = A + 12; the loop is
 * still active in the handler (LPCOUNTk = 3: no step was taken). The handler ends the loop
 * (LPCOUNTk = 0) and returns to A + 12, which then runs: x13 = 3 after the body.
 * The case is run for k = 0 and k = 1 (loop 0 inactive) with A + 12 at each halfword offset
 * of a 64-bit fetch line: 0, 2, 4 and 6 (at 6 the instruction straddles two lines and LPENDk
 * is halfword 0 of the next line). The padding before A is 16-bit C.NOPs after a .balign 8.
 * Checks: handler count, mcause, mepc, mtval, x13 at the trap, LPCOUNTk in the handler,
 * x13 and LPCOUNTk after the case. */
#include "od_hwloop_asm.h"

#define CSR_LPCOUNT0 0x806
#define CSR_LPCOUNT1 0x80A

  .text
  .balign 4
/* s8 count, s9 mcause, s10 mepc, s11 mtval, s7 x13 at the trap, s6 LPCOUNTk at the trap */
handler:
  addi s8, s8, 1
  csrr s9, mcause
  csrr s10, mepc
  csrr s11, mtval
  mv s7, x13
  beqz s5, 1f
  csrr s6, CSR_LPCOUNT1
  csrw CSR_LPCOUNT1, zero
  mret
1:
  csrr s6, CSR_LPCOUNT0
  csrw CSR_LPCOUNT0, zero
  mret

/* One case: loop k, pad halfwords of C.NOP after a .balign 8 before the LP.SETUP at A, so
 * that A + 12 is at byte (2 * pad + 12) mod 8 of its line; base is the first check code. */
.macro lpend_case k, pad, base
  li s8, 0
  li s9, 0
  li s10, 0
  li s11, -1
  li s7, -1
  li s6, -1
  li s5, \k
  li x13, 0
  li x5, 3
  .option push
  .option rvc
  .balign 8
  .rept \pad
  c.nop
  .endr
  .option pop
  lp_setup \k, 5, .Lend\@ + 2
  addi x13, x13, 1
  addi x13, x13, 1
.Lend\@:
  addi x13, x13, 1
  check s8, 1, \base
  check s9, 25, \base + 1
  la t0, .Lend\@
  check_eq s10, t0, \base + 2
  check_eq s11, t0, \base + 3
  check s7, 2, \base + 4
  check s6, 3, \base + 5
  check x13, 3, \base + 6
  csrr t1, CSR_LPCOUNT0
  check t1, 0, \base + 7
  csrr t1, CSR_LPCOUNT1
  check t1, 0, \base + 8
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  lpend_case 0, 2, 10
  lpend_case 0, 3, 20
  lpend_case 0, 0, 30
  lpend_case 0, 1, 40
  lpend_case 1, 2, 50
  lpend_case 1, 3, 60
  lpend_case 1, 0, 70
  lpend_case 1, 1, 80
  .option pop
  pass
