/* A mispredict behind an external access that traps at W (timing chapter, "Accesses outside
 * the DTCMs": the access waits at W, E1 holds the younger instructions; pipeline control: the
 * W flush of a trap wins over a redirect from E1). Each case is an external load that takes an
 * exception at W followed by a branch that is taken but predicted not taken (a static branch
 * met once: BTB miss), so in a cycle of the load at W the branch in E1 may resolve as a
 * mispredict. The trap must win: the load traps with its own mcause, mtval and mepc, the
 * branch runs only after the handler's return (to mepc + 4), and the branch's fall-through (a
 * fail) never runs. The branch follows the load as the next bundle, behind an independent
 * ADDI pair partner, or behind one or two DTCM loads (slot 0 only, so each takes an issue
 * cycle: the branch's first E1 cycle falls 2 or 3 cycles after the load's, in the load's
 * first W cycle or after it). Cases:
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

/* between the load and the branch: an ADDI pair partner (kind 1), or one or two DTCM loads
 * (kind 2, 3) */
.macro filler kind
  .if \kind == 1
  addi s8, s8, 1
  .endif
  .if \kind >= 2
  lw t3, -4(sp)
  .endif
  .if \kind == 3
  lw t3, -8(sp)
  .endif
.endm

/* load (op) at label lbl, the filler, the mispredicting branch; then checks mcause = cause,
 * mtval = tval register, mepc = lbl, one more trap; codes code .. code + 4 */
.macro race op, lbl, cause, tval, kind, code
  la t2, ext_trap_rec
  lw s6, 16(t2)
  .balign 8
\lbl:
  \op
  filler \kind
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

/* a load that succeeds, the filler, then the mispredicting branch */
.macro no_trap lbl, kind, code
  la t2, ext_trap_rec
  lw s6, 16(t2)
  .balign 8
\lbl:
  lw a1, 0x40(s2)
  filler \kind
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
  ext_trap_on
  li s2, EXT_DEV
  li s3, OD_IRQ_BASE + 0x0020
  li s4, EXT_ERR
  li a2, 0x1badb002
  sw a2, 0x40(s2)
  li s8, 0

  addi s5, s2, 0x4a
  race "lw a1, 0x4a(s2)", ra0, 4, s5, 0, 10
  race "lw a1, 0x4a(s2)", ra1, 4, s5, 1, 20
  race "lw a1, 0x4a(s2)", ra2, 4, s5, 2, 30
  race "lw a1, 0x4a(s2)", ra3, 4, s5, 3, 40
  race "lw a1, 0(s3)", rb0, EXT_LOAD_ACCESS, s3, 0, 50
  race "lw a1, 0(s3)", rb1, EXT_LOAD_ACCESS, s3, 1, 60
  race "lw a1, 0(s3)", rb2, EXT_LOAD_ACCESS, s3, 2, 70
  race "lw a1, 0(s3)", rb3, EXT_LOAD_ACCESS, s3, 3, 80
  race "lw a1, 0(s4)", rc0, EXT_LOAD_ACCESS, s4, 0, 90
  race "lw a1, 0(s4)", rc1, EXT_LOAD_ACCESS, s4, 1, 100
  race "lw a1, 0(s4)", rc2, EXT_LOAD_ACCESS, s4, 2, 110
  race "lw a1, 0(s4)", rc3, EXT_LOAD_ACCESS, s4, 3, 120
  no_trap rd0, 0, 130
  no_trap rd1, 1, 140
  no_trap rd2, 2, 150
  no_trap rd3, 3, 160
  /* the ADDI partners retired once each, after the handler's return or with the load */
  check s8, 4, 170
  .option pop
  pass
