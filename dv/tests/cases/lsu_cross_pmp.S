/* PMP on misaligned DTCM loads that touch two 4-byte granules (PMP page; load-store unit
 * page, misaligned loads): every granule the load touches is checked, and the
 * lowest-numbered region that matches either granule must match and allow both. In user
 * mode, with TOR regions whose boundaries fall between the two granules of a load:
 * - A: [0, X + 8) RWX, [X + 8, X + 16) no permission, above RWX. LW, LH, LHU, FLW, PLW
 *   (post-modify), PLH (pre-modify) and the X half of a PLXY across the boundary at X + 8
 *   (first granule allowed) and at X + 16 (second granule allowed) take a precise load access
 *   fault: cause 5, mtval the load's address, mepc the load, no register and no pointer
 *   written. Loads across a granule or a row with both granules in one allowing region are
 *   performed.
 * - B: [0, Y + 8) RWX, [Y + 8, Y + 16) R, above RWX: both granules of a load at Y + 6 are
 *   readable, but by two regions, so it faults (the lowest-numbered matching region must hold
 *   every byte); a PLXY whose Y half is that load faults with mtval the Y address.
 * - C: [0, X + 8) RWX, [X + 8, X + 16) none, [X + 16, Y + 8) RWX, [Y + 8, Y + 16) none: a
 *   PLXY whose two halves both fault reports the Y address (the Y check comes before the X
 *   check), one whose X half alone faults the X address, one whose Y half alone faults the Y
 *   address; a PLXY with both halves across allowed granules is performed.
 * In machine mode an unlocked region allows, but a load across two regions still faults.
 * Expected values: the buffers hold
 * byte i = (i * M + A) & 0xff (written by the assembler); the loads are checked against that
 * formula computed by the assembler. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define XM 0x3b
#define XA 0x5c
#define YM 0x57
#define YA 0xa3
#define SENT 0x5a5a5a5a
#define PMP_TOR 0x08
#define PMP_R 0x01
#define PMP_RWX 0x07

  .section .data
  .balign 64
xp:
  .set KK, 0
  .rept 64
  .byte ((KK * XM + XA) & 0xff)
  .set KK, KK + 1
  .endr
  .section .ydata, "aw"
  .balign 64
yp:
  .set KK, 0
  .rept 64
  .byte ((KK * YM + YA) & 0xff)
  .set KK, KK + 1
  .endr

  .section .bss
  .balign 4
rec:
  .space 12

  .text
  .balign 4
/* machine mode: ECALL from user mode continues at s9; any other trap is recorded (mcause,
 * mtval, mepc) and returns past the 4-byte instruction */
handler:
  csrr t0, mcause
  li t1, 8
  beq t0, t1, 1f
  la t1, rec
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  csrr t0, mepc
  sw t0, 8(t1)
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  jr s9

/* EV = the load of size bytes at offset o of buffer r (0 xp, 1 yp), sign-extended when sgn */
.macro pval r, o, size, sgn
  .set EV, 0
  .set KK, 0
  .rept \size
  .if \r == 0
  .set EV, EV | (((((\o) + KK) * XM + XA) & 0xff) << (8 * KK))
  .else
  .set EV, EV | (((((\o) + KK) * YM + YA) & 0xff) << (8 * KK))
  .endif
  .set KK, KK + 1
  .endr
  .if \sgn && (\size < 4)
  .set EV, ((EV ^ (1 << (8 * \size - 1))) - (1 << (8 * \size - 1)))
  .endif
.endm

/* "insn" (after "pre") takes a load access fault: cause 5, mtval = tval (a register), mepc
 * the instruction, a2 and a3 unchanged (SENT); "post" then runs */
.macro ufault pre, insn, post, tval, code
  sw zero, 0(s1)
  li a2, SENT
  li a3, SENT
  \pre
.Luf\@:
  \insn
  \post
  lw t2, 0(s1)
  check t2, 5, \code
  lw t2, 4(s1)
  check_eq t2, \tval, \code + 1
  lw t2, 8(s1)
  la t3, .Luf\@
  check_eq t2, t3, \code + 2
  check a2, SENT, \code + 3
  check a3, SENT, \code + 4
.endm

/* the load "insn" of size bytes at offset o of buffer r into a2 is performed */
.macro uload insn, r, o, size, sgn, code
  sw zero, 0(s1)
  \insn
  lw t2, 0(s1)
  check t2, 0, \code
  pval \r, \o, \size, \sgn
  check a2, EV, \code + 1
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, xp
  la s1, rec
  la s2, yp
  li t0, 4
  mset 0, 5
  mset 2, 5
  mset 4, 5
  pmode 0, 0
  pmode 2, 0
  pmode 4, 0

  /* A */
  addi t0, s0, 8
  srli t0, t0, 2
  csrw pmpaddr0, t0
  addi t0, s0, 16
  srli t0, t0, 2
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr2, t0
  li t0, ((PMP_TOR | PMP_RWX) << 16) | (PMP_TOR << 8) | (PMP_TOR | PMP_RWX)
  csrw pmpcfg0, t0
  la s9, a_machine
  li t0, 0x1800
  csrc mstatus, t0
  la t0, a_user
  csrw mepc, t0
  mret
a_user:
  addi s3, s0, 6
  ufault nop, "lw a2, 6(s0)", nop, s3, 100
  addi s3, s0, 14
  ufault nop, "lw a2, 14(s0)", nop, s3, 110
  addi s3, s0, 7
  ufault nop, "lh a2, 7(s0)", nop, s3, 120
  addi s3, s0, 15
  ufault nop, "lhu a2, 15(s0)", nop, s3, 130
  addi s3, s0, 5
  ufault "fmv.w.x f1, a2", "flw f1, 5(s0)", "fmv.x.w a2, f1", s3, 140
  addi s3, s0, 13
  ufault "fmv.w.x f1, a2", "flw f1, 13(s0)", "fmv.x.w a2, f1", s3, 150
  /* PLW post-modify at X + 6 and PLH pre-modify onto X + 15: the pointer does not move */
  addi s3, s0, 6
  ufault "pset 2, 19", "plw 12, 2, 1", "pget 14, 2", s3, 160
  check_eq a4, s3, 165
  addi s3, s0, 15
  addi s4, s0, 11
  ufault "pset 2, 20", "plh 12, 2, 2", "pget 14, 2", s3, 170
  check_eq a4, s4, 175
  /* PLXY, the X half across X + 8, the Y half an allowed aligned word */
  addi s3, s0, 6
  ufault "pset 0, 19; pset 4, 18", "plxy 12, 13, 0, 0, 3", "pget 14, 0; pget 15, 4", s3, 180
  check_eq a4, s3, 185
  check_eq a5, s2, 186
  /* both granules in one allowing region: performed */
  uload "lw a2, 2(s0)", 0, 2, 4, 0, 200
  uload "lw a2, 19(s0)", 0, 19, 4, 0, 210
  uload "lw a2, 22(s0)", 0, 22, 4, 0, 220
  uload "lh a2, 23(s0)", 0, 23, 2, 1, 230
  uload "lw a2, 6(s2)", 1, 6, 4, 0, 240
  addi t0, s0, 30
  pset 2, 5
  uload "plw 12, 2, 1", 0, 30, 4, 0, 250
  pget 14, 2
  addi t2, s0, 34
  check_eq a4, t2, 255
  addi t0, s0, 38
  pset 0, 5
  addi t0, s2, 13
  pset 4, 5
  uload "plxy 12, 13, 0, 0, 3", 0, 38, 4, 0, 260
  pval 1, 13, 4, 0
  check a3, EV, 262
  ecall
a_machine:
  /* machine mode: the unlocked regions allow, but a load that two regions match in part
   * still faults (the matching region must hold every byte, whatever its lock bit) */
  addi s3, s0, 6
  ufault nop, "lw a2, 6(s0)", nop, s3, 280
  uload "lw a2, 9(s0)", 0, 9, 4, 0, 290

  /* B */
  addi t0, s2, 8
  srli t0, t0, 2
  csrw pmpaddr0, t0
  addi t0, s2, 16
  srli t0, t0, 2
  csrw pmpaddr1, t0
  li t0, ((PMP_TOR | PMP_RWX) << 16) | ((PMP_TOR | PMP_R) << 8) | (PMP_TOR | PMP_RWX)
  csrw pmpcfg0, t0
  la s9, b_machine
  li t0, 0x1800
  csrc mstatus, t0
  la t0, b_user
  csrw mepc, t0
  mret
b_user:
  addi s3, s2, 6
  ufault nop, "lw a2, 6(s2)", nop, s3, 300
  addi s3, s2, 7
  ufault nop, "lh a2, 7(s2)", nop, s3, 310
  addi s3, s2, 6
  ufault "pset 4, 19; pset 0, 8", "plxy 12, 13, 0, 0, 3", "pget 14, 0; pget 15, 4", s3, 320
  check_eq a4, s0, 325
  check_eq a5, s3, 326
  /* inside [Y + 8, Y + 16) alone: read allowed */
  uload "lw a2, 9(s2)", 1, 9, 4, 0, 330
  uload "lw a2, 2(s2)", 1, 2, 4, 0, 340
  ecall
b_machine:

  /* C */
  addi t0, s0, 8
  srli t0, t0, 2
  csrw pmpaddr0, t0
  addi t0, s0, 16
  srli t0, t0, 2
  csrw pmpaddr1, t0
  addi t0, s2, 8
  srli t0, t0, 2
  csrw pmpaddr2, t0
  addi t0, s2, 16
  srli t0, t0, 2
  csrw pmpaddr3, t0
  li t0, (PMP_TOR << 24) | ((PMP_TOR | PMP_RWX) << 16) | (PMP_TOR << 8) | (PMP_TOR | PMP_RWX)
  csrw pmpcfg0, t0
  la s9, c_machine
  li t0, 0x1800
  csrc mstatus, t0
  la t0, c_user
  csrw mepc, t0
  mret
c_user:
  /* both halves denied: the Y address */
  addi s3, s2, 6
  addi s4, s0, 6
  ufault "pset 0, 20; pset 4, 19", "plxy 12, 13, 0, 0, 3", "pget 14, 0; pget 15, 4", s3, 400
  check_eq a4, s4, 405
  check_eq a5, s3, 406
  /* the X half alone denied (X + 14), the Y half allowed (Y + 2) */
  addi s3, s2, 2
  addi s4, s0, 14
  ufault "pset 0, 20; pset 4, 19", "plxy 12, 13, 0, 0, 3", "pget 14, 0; pget 15, 4", s4, 410
  check_eq a4, s4, 415
  check_eq a5, s3, 416
  /* the Y half alone denied (Y + 14), the X half allowed (X + 2) */
  addi s3, s2, 14
  addi s4, s0, 2
  ufault "pset 0, 20; pset 4, 19", "plxy 12, 13, 0, 0, 3", "pget 14, 0; pget 15, 4", s3, 420
  check_eq a4, s4, 425
  check_eq a5, s3, 426
  /* the X half across a row, the Y half across a granule, in allowed regions: performed,
   * both pointers moved */
  addi t0, s0, 22
  pset 0, 5
  addi t0, s2, 3
  pset 4, 5
  uload "plxy 12, 13, 0, 0, 3", 0, 22, 4, 0, 430
  pval 1, 3, 4, 0
  check a3, EV, 432
  pget 14, 0
  addi t2, s0, 26
  check_eq a4, t2, 433
  pget 14, 4
  addi t2, s2, 7
  check_eq a4, t2, 434
  ecall
c_machine:
  csrw pmpcfg0, zero
  .option pop
  pass
