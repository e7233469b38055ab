/* A mispredict behind an external access that traps at W (timing chapter, "Accesses outside
 * the DTCMs": the access waits at W, E1 holds the younger instructions; pipeline control: the
 * W flush of a trap wins over a redirect from E1). Each case is an external load that takes an
 * exception at W followed by a branch that is taken but predicted not taken (a static branch
 * met once: BTB miss), so in the cycle the load traps the branch in E1 may resolve as a
 * mispredict. The trap must win: the load traps with its own mcause, mtval and mepc, the
 * branch runs only after the handler's return (to mepc + 4), and the branch's fall-through (a
 * fail) never runs. Cases, each with the branch as the next bundle (distance 1) and behind an
 * independent ADDI pair partner (distance 2):
 *   A misaligned device load (never leaves, traps in its first W cycle): mcause 4;
 *   B load of an unmapped peripheral offset (answered with an error): mcause 5;
 *   C device load answered SLVERR (an address outside the agent's windows): mcause 5;
 *   D a device load that succeeds, then the same mispredicting branch: no trap, the load is
 *     read once.
 * The reference model checks every retired instruction and trap; the AXI memory agent's
 * counts (+axi_counts) show the device words read exactly as often as executed. */
#include "od_ext.h"

  ext_trap_data

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 2
  .word EXT_DEV + 0x40, 4, 1
  .word EXT_DEV + 0x48, 0, 0

  .text
  ext_trap_handler

/* load (op) at label lbl, optional pair partner, the mispredicting branch; then checks
 * mcause = cause, mtval = tval register, mepc = lbl, one more trap; code .. code + 3 */
.macro race op, lbl, cause, tval, pair, code
  la t2, ext_trap_rec
  lw s6, 16(t2)
  .balign 8
\lbl:
  \op
  .if \pair
  addi s8, s8, 1
  .endif
  beq zero, zero, .Ltaken\@
  fail \code
.Ltaken\@:
  la t2, ext_trap_rec
  lw t3, 4(t2)
  check t3, \cause, \code + 1
  lw t3, 8(t2)
  check_eq t3, \tval, \code + 2
  lw t3, 12(t2)
  la t4, \lbl
  check_eq t3, t4, \code + 3
  lw t3, 16(t2)
  sub t3, t3, s6
  check t3, 1, \code + 4
.endm

/* a load that succeeds, then the mispredicting branch */
.macro no_trap lbl, pair, code
  la t2, ext_trap_rec
  lw s6, 16(t2)
  .balign 8
\lbl:
  lw a1, 0x40(s2)
  .if \pair
  addi s8, s8, 1
  .endif
  beq zero, zero, .Ltaken\@
  fail \code
.Ltaken\@:
  check_eq a1, a2, \code + 1
  la t2, ext_trap_rec
  lw t3, 16(t2)
  check_eq t3, s6, \code + 2
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, ext_trap
  csrw mtvec, t0
  li s2, EXT_DEV
  li s3, OD_IRQ_BASE + 0x0020
  li s4, EXT_ERR
  li a2, 0x1badb002
  sw a2, 0x40(s2)
  li s8, 0

  addi s5, s2, 0x4a
  race "lw a1, 0x4a(s2)", ra1, 4, s5, 0, 10
  race "lw a1, 0x4a(s2)", ra2, 4, s5, 1, 20
  race "lw a1, 0(s3)", rb1, EXT_LOAD_ACCESS, s3, 0, 30
  race "lw a1, 0(s3)", rb2, EXT_LOAD_ACCESS, s3, 1, 40
  race "lw a1, 0(s4)", rc1, EXT_LOAD_ACCESS, s4, 0, 50
  race "lw a1, 0(s4)", rc2, EXT_LOAD_ACCESS, s4, 1, 60
  no_trap rd1, 0, 70
  no_trap rd2, 1, 80
  no_trap rd3, 0, 90
  no_trap rd4, 1, 100
  /* the pair partners retired once each, after the handler's return or with the load */
  check s8, 5, 110
  .option pop
  pass
