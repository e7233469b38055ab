/* Misaligned DTCM loads across 8-byte rows. A LH, LHU, LW, FLW, PLW, PLH or either half of a
 * PLXY whose bytes all lie in one DTCM is performed at any byte offset and returns the bytes
 * at its address, also when it runs into the next row (the other bank, or the next row of
 * bank 0); one that runs past the DTCM's end traps with cause 4 and mtval its address,
 * writing no register and moving no pointer. Checked here:
 * - every size at every byte offset of four rows of each DTCM (bank 0, bank 1, bank 0 of the
 *   next row, bank 1): LH, LHU, LW, FLW and C.LW with the address in a register, PLW and PLH
 *   with post-modify by one byte, pre-modify and [p + rs2], PLXY with both pointers
 *   post-modified by one byte in opposite directions (the X half at every offset against the
 *   Y half at every offset) and with [p] at equal offsets;
 * - every size at every offset of the last row of each DTCM: inside the row performed, past
 *   the end a precise cause 4 (mtval, mepc, destination and pointers unchanged), for PLXY
 *   the X half and the Y half in turn;
 * - misaligned loads outside the DTCMs (ITCM, AXI memory, peripheral region) and misaligned
 *   stores (SW, SH, PSW, PSH) still trap with cause 4 and 6;
 * - a store or two right before a row-crossing load, on its first word, its second word or
 *   both, covering the bytes it reads wholly, in part (the load replays; a post-modified
 *   pointer moves once) or not at all, youngest entry first; the stored bytes read back.
 * Expected values: the buffers are filled at run time with byte i = (i * M + A) & 0xff
 * (pfill), and the expected value of a load is that formula at its offsets (pexp), or for
 * the store cases the formula with the stored bytes over it, computed by the assembler. */
#include "od_test.h"
#include "od_dsp_asm.h"

/* fill patterns: X buffer, Y buffer, last row of X, last row of Y */
#define XM 0x3b
#define XA 0x5c
#define YM 0x57
#define YA 0xa3
#define LXM 0x2d
#define LXA 0x71
#define LYM 0x65
#define LYA 0x1e
#define SENT 0x5a5a5a5a
/* store-buffer windows: 24 bytes each from offset 32 of each buffer */
#define WIN(k) (32 + 24 * (k))
#define XBYTES (32 + 24 * 18)
#define YBYTES (32 + 24 * 4)

  .section .data
  .balign 16
xbuf:
  .space XBYTES
  .section .ydata, "aw"
  .balign 16
ybuf:
  .space YBYTES

  .section .bss
  .balign 4
rec:
  .space 12

  .text
  .balign 4
/* records mcause, mtval, mepc and returns past the 4-byte trapping instruction */
handler:
  la t1, rec
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  csrr t0, mepc
  sw t0, 8(t1)
  addi t0, t0, 4
  csrw mepc, t0
  mret

/* a1 bytes at a0 = pattern (i * a3 + a4) & 0xff, i = 0 .. a1 - 1; uses t3, t4, t5 */
pfill:
  li t3, 0
1:
  mul t5, t3, a3
  add t5, t5, a4
  andi t5, t5, 0xff
  add t4, a0, t3
  sb t5, 0(t4)
  addi t3, t3, 1
  blt t3, a1, 1b
  ret

/* a0 = the a1 pattern bytes (i * a3 + a4) & 0xff at i = a0 .. a0 + a1 - 1, little-endian;
 * uses t3, t4, t5 */
pexp:
  add t3, a0, a1
  li t4, 0
1:
  addi t3, t3, -1
  mul t5, t3, a3
  add t5, t5, a4
  andi t5, t5, 0xff
  slli t4, t4, 8
  or t4, t4, t5
  bne t3, a0, 1b
  mv a0, t4
  ret

/* a0 = pexp of offset s5, size bytes, pattern mul/add, sign-extended when sgn */
.macro expect size, sgn, mul, add
  mv a0, s5
  li a1, \size
  li a3, \mul
  li a4, \add
  jal ra, pexp
  .if \sgn && (\size < 4)
  slli a0, a0, 32 - 8 * \size
  srai a0, a0, 32 - 8 * \size
  .endif
.endm

/* Loop over the offsets s5 = 0 .. last of the buffer at base: s7 = base + s5, "load" writes
 * a2 (sentinel before), checked against the pattern; code + offset on a mismatch. */
.macro sweep load, base, size, sgn, mul, add, last, code
  li s5, 0
.Lsw\@:
  li a2, SENT
  add s7, \base, s5
  \load
  expect \size, \sgn, \mul, \add
  bne a2, a0, .Lswf\@
  addi s5, s5, 1
  li t2, \last
  ble s5, t2, .Lsw\@
  j .Lswe\@
.Lswf\@:
  li a0, \code
  add a0, a0, s5
  j od_exit
.Lswe\@:
.endm

/* The load at offset s5 of a last row (s7 = base + s5), size bytes, after "pre": performed
 * when it ends inside the row (no trap, a2 the pattern, a3 = pd), else cause 4 with mtval =
 * s7, mepc = the load, a2 = SENT and a3 = td. "post" runs after the load and leaves in a3 the
 * pointer's offset from s7 (a3 is 0 before "pre" for loads without a pointer). */
.macro lastrow pre, load, post, base, size, sgn, mul, add, pd, td, code
  li s5, 0
.Llr\@:
  sw zero, 0(s1)
  li a2, SENT
  fmv.w.x f1, a2
  li a3, 0
  add s7, \base, s5
  \pre
.Llri\@:
  \load
  \post
  mv s9, a3
  li t2, 8 - \size
  bgt s5, t2, .Llrt\@
  lw t2, 0(s1)
  bnez t2, .Llrf\@
  li t2, \pd
  bne s9, t2, .Llrf\@
  expect \size, \sgn, \mul, \add
  bne a2, a0, .Llrf\@
  j .Llrn\@
.Llrt\@:
  lw t2, 0(s1)
  li t6, 4
  bne t2, t6, .Llrf\@
  lw t2, 4(s1)
  bne t2, s7, .Llrf\@
  lw t2, 8(s1)
  la t6, .Llri\@
  bne t2, t6, .Llrf\@
  li t6, SENT
  bne a2, t6, .Llrf\@
  li t2, \td
  bne s9, t2, .Llrf\@
.Llrn\@:
  addi s5, s5, 1
  li t2, 8
  blt s5, t2, .Llr\@
  j .Llre\@
.Llrf\@:
  li a0, \code
  add a0, a0, s5
  j od_exit
.Llre\@:
.endm

/* "insn" traps with cause and mtval = reg */
.macro expect_trap insn, cause, reg, code
  sw zero, 0(s1)
  \insn
  lw t2, 0(s1)
  check t2, \cause, \code
  lw t2, 4(s1)
  check_eq t2, \reg, \code + 1
.endm

/* Assembler-computed expectations of the store cases: the byte at offset a of buffer r (0 X,
 * 1 Y) after stores s1 (offset, bytes, value) and then s2 over the pattern. */
.macro mbyte r, a, s1o, s1s, s1v, s2o, s2s, s2v
  .if \r == 0
  .set MB, (((\a) * XM + XA) & 0xff)
  .else
  .set MB, (((\a) * YM + YA) & 0xff)
  .endif
  .if ((\a) >= (\s1o)) && ((\a) < (\s1o) + (\s1s))
  .set MB, (((\s1v) >> (8 * ((\a) - (\s1o)))) & 0xff)
  .endif
  .if ((\a) >= (\s2o)) && ((\a) < (\s2o) + (\s2s))
  .set MB, (((\s2v) >> (8 * ((\a) - (\s2o)))) & 0xff)
  .endif
.endm

/* EV = the load of size bytes at offset o of buffer r after the stores, sign-extended when
 * sgn */
.macro mval r, o, size, sgn, s1o, s1s, s1v, s2o, s2s, s2v
  .set EV, 0
  .set KK, 0
  .rept \size
  mbyte \r, (\o) + KK, \s1o, \s1s, \s1v, \s2o, \s2s, \s2v
  .set EV, EV | (MB << (8 * KK))
  .set KK, KK + 1
  .endr
  .if \sgn && (\size < 4)
  .set EV, ((EV ^ (1 << (8 * \size - 1))) - (1 << (8 * \size - 1)))
  .endif
.endm

/* the 24 bytes of window w of buffer r after the stores, as data */
.macro wbytes r, w, s1o, s1s, s1v, s2o, s2s, s2v
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  mbyte \r, (\w) + \k, \s1o, \s1s, \s1v, \s2o, \s2s, \s2v
  .byte MB
  .endr
.endm

/* Store case: stores st1 (and st2) of buffer r (base register base) at byte offsets s1o, s2o
 * of window w, right before "load" (the load of lsize bytes at window offset lo, into a2 or
 * through s7 = base + WIN(w) + lo); checks a2 and then the window's 24 bytes read back with
 * LBU. */
.macro sbcase code, r, base, w, load, lo, lsize, lsgn, st1, s1o, s1s, s1v, st2=none, s2o=0, \
    s2s=0, s2v=0
  .pushsection .rodata
.Lwin\@:
  wbytes \r, WIN(\w), WIN(\w) + \s1o, \s1s, \s1v, WIN(\w) + \s2o, \s2s, \s2v
  .popsection
  addi s7, \base, WIN(\w) + \lo
  addi t3, \base, WIN(\w) + \s1o
  addi a5, \base, WIN(\w) + \s2o
  li t4, \s1v
  li t5, \s2v
  li a2, SENT
  \st1 t4, 0(t3)
  .ifnc \st2, none
  \st2 t5, 0(a5)
  .endif
  \load
  mval \r, WIN(\w) + \lo, \lsize, \lsgn, WIN(\w) + \s1o, \s1s, \s1v, WIN(\w) + \s2o, \s2s, \s2v
  check a2, EV, \code
  addi a0, \base, WIN(\w)
  la a1, .Lwin\@
  jal ra, cmpwin
  beqz a0, .Lsbok\@
  li a0, \code + 1
  j od_exit
.Lsbok\@:
.endm

/* a0 = 0 when the 24 bytes at a0 equal those at a1; uses t3, t4, t5 */
cmpwin:
  li t3, 24
1:
  lbu t4, 0(a0)
  lbu t5, 0(a1)
  bne t4, t5, 2f
  addi a0, a0, 1
  addi a1, a1, 1
  addi t3, t3, -1
  bnez t3, 1b
  li a0, 0
  ret
2:
  li a0, 1
  ret

TEST_BEGIN
  .option push
  .option norvc
  mv s10, ra
  la t0, handler
  csrw mtvec, t0
  la s0, xbuf
  la s1, rec
  la s2, ybuf
  /* last rows: the X DTCM ends at the stack top, the Y DTCM (same size) 1 MB above */
  la s3, __stack_top
  li t0, 0x100000
  add s4, s3, t0
  addi s3, s3, -8
  addi s4, s4, -8
  mv a0, s0
  li a1, XBYTES
  li a3, XM
  li a4, XA
  jal ra, pfill
  mv a0, s2
  li a1, YBYTES
  li a3, YM
  li a4, YA
  jal ra, pfill
  mv a0, s3
  li a1, 8
  li a3, LXM
  li a4, LXA
  jal ra, pfill
  mv a0, s4
  li a1, 8
  li a3, LYM
  li a4, LYA
  jal ra, pfill

  /* every size at every offset of four rows of each DTCM */
  sweep "lh a2, 0(s7)", s0, 2, 1, XM, XA, 30, 1000
  sweep "lhu a2, 0(s7)", s0, 2, 0, XM, XA, 30, 1100
  sweep "lw a2, 0(s7)", s0, 4, 0, XM, XA, 28, 1200
  sweep "flw f1, 0(s7); fmv.x.w a2, f1", s0, 4, 0, XM, XA, 28, 1300
  sweep "lh a2, 0(s7)", s2, 2, 1, YM, YA, 30, 1400
  sweep "lhu a2, 0(s7)", s2, 2, 0, YM, YA, 30, 1500
  sweep "lw a2, 0(s7)", s2, 4, 0, YM, YA, 28, 1600
  sweep "flw f1, 0(s7); fmv.x.w a2, f1", s2, 4, 0, YM, YA, 28, 1700
  /* C.LW and C.FLW with a misaligned base (a5 = x15) */
  .option push
  .option rvc
  sweep "mv a5, s7; c.lw a2, 0(a5)", s0, 4, 0, XM, XA, 28, 1800
  sweep "addi a5, s7, -4; c.flw fa1, 4(a5); fmv.x.w a2, fa1", s2, 4, 0, YM, YA, 28, 1900
  .option pop

  /* PLW and PLH with post-modify by one byte: p2 walks the X buffer, p6 the Y buffer */
  li t0, 1
  mset 2, 5
  mset 6, 5
  pmode 2, 0
  pmode 6, 0
  pset 2, 8
  pset 6, 18
  sweep "plw 12, 2, 1", s0, 4, 0, XM, XA, 28, 2000
  pget 13, 2
  addi t2, s0, 29
  check_eq a3, t2, 2050
  sweep "plh 12, 6, 1", s2, 2, 1, YM, YA, 30, 2100
  pget 13, 6
  addi t2, s2, 31
  check_eq a3, t2, 2150
  pset 2, 8
  sweep "plh 12, 2, 1", s0, 2, 1, XM, XA, 30, 2200
  pset 6, 18
  sweep "plw 12, 6, 1", s2, 4, 0, YM, YA, 28, 2300
  /* pre-modify: the pointer one byte before, modified by one, then the access */
  addi t0, s0, -1
  pset 3, 5
  li t0, 1
  mset 3, 5
  pmode 3, 0
  sweep "plw 12, 3, 2", s0, 4, 0, XM, XA, 28, 2400
  addi t0, s2, -1
  pset 3, 5
  sweep "plh 12, 3, 2", s2, 2, 1, YM, YA, 30, 2500
  /* [p + rs2], the index in x9 (s1 kept in s11 meanwhile) */
  mv s11, s1
  pset 7, 8
  sweep "mv s1, s5; plw 12, 7, 3, 9", s0, 4, 0, XM, XA, 28, 2600
  pset 7, 18
  sweep "mv s1, s5; plh 12, 7, 3, 9", s2, 2, 1, YM, YA, 30, 2700
  mv s1, s11
  pget 13, 7
  check_eq a3, s2, 2750

  /* PLXY, both pointers post-modified: X from offset 0 up by one, Y from 28 down by one;
   * every pair of offsets (o, 28 - o), a2 the X word, a3 the Y word */
  li t0, 1
  mset 0, 5
  li t0, -1
  mset 4, 5
  pmode 0, 0
  pmode 4, 0
  pset 0, 8
  addi t0, s2, 28
  pset 4, 5
  li s5, 0
.Lxy:
  li a2, SENT
  li a3, SENT
  plxy 12, 13, 0, 0, 3
  mv s8, a3
  mv s9, a2
  expect 4, 0, XM, XA
  bne s9, a0, .Lxyf
  li t2, 28
  sub s5, t2, s5
  expect 4, 0, YM, YA
  li t2, 28
  sub s5, t2, s5
  bne s8, a0, .Lxyf
  addi s5, s5, 1
  li t2, 28
  ble s5, t2, .Lxy
  pget 13, 0
  addi t2, s0, 29
  check_eq a3, t2, 2850
  pget 13, 4
  addi t2, s2, -1
  check_eq a3, t2, 2851
  /* PLXY [p] at equal offsets of both buffers */
  li s5, 0
.Lxy2:
  add t0, s0, s5
  pset 1, 5
  add t0, s2, s5
  pset 5, 5
  plxy 12, 13, 1, 1, 0
  mv s8, a3
  mv s9, a2
  expect 4, 0, XM, XA
  bne s9, a0, .Lxyf2
  expect 4, 0, YM, YA
  bne s8, a0, .Lxyf2
  addi s5, s5, 1
  li t2, 28
  ble s5, t2, .Lxy2
  j .Lxy_done
.Lxyf:
  li a0, 2800
  add a0, a0, s5
  j od_exit
.Lxyf2:
  li a0, 2900
  add a0, a0, s5
  j od_exit
.Lxy_done:

  /* the last row of each DTCM: past the end, cause 4 */
  lastrow nop, "lh a2, 0(s7)", nop, s3, 2, 1, LXM, LXA, 0, 0, 3000
  lastrow nop, "lhu a2, 0(s7)", nop, s3, 2, 0, LXM, LXA, 0, 0, 3100
  lastrow nop, "lw a2, 0(s7)", nop, s3, 4, 0, LXM, LXA, 0, 0, 3200
  lastrow nop, "flw f1, 0(s7)", "fmv.x.w a2, f1", s3, 4, 0, LXM, LXA, 0, 0, 3300
  lastrow nop, "lh a2, 0(s7)", nop, s4, 2, 1, LYM, LYA, 0, 0, 3400
  lastrow nop, "lhu a2, 0(s7)", nop, s4, 2, 0, LYM, LYA, 0, 0, 3450
  lastrow nop, "lw a2, 0(s7)", nop, s4, 4, 0, LYM, LYA, 0, 0, 3500
  lastrow nop, "flw f1, 0(s7)", "fmv.x.w a2, f1", s4, 4, 0, LYM, LYA, 0, 0, 3600
  /* PLW and PLH with post-modify by 16 (the pointer moves by 16 only when the load is
   * performed) and with pre-modify by 16 from 16 bytes below (it stays put when the load
   * traps) */
  li t0, 16
  mset 2, 5
  mset 6, 5
  lastrow "pset 2, 23", "plw 12, 2, 1", "pget 13, 2; sub a3, a3, s7", s3, 4, 0, LXM, LXA, \
    16, 0, 3700
  lastrow "pset 6, 23", "plh 12, 6, 1", "pget 13, 6; sub a3, a3, s7", s4, 2, 1, LYM, LYA, \
    16, 0, 3800
  lastrow "addi t2, s7, -16; pset 2, 7", "plh 12, 2, 2", "pget 13, 2; sub a3, a3, s7", s3, \
    2, 1, LXM, LXA, 0, -16, 3900
  lastrow "addi t2, s7, -16; pset 6, 7", "plw 12, 6, 2", "pget 13, 6; sub a3, a3, s7", s4, \
    4, 0, LYM, LYA, 0, -16, 3950
  /* PLXY, X half in the last X row, Y half an aligned word of the Y buffer; then the X half
   * an aligned word of the X buffer and the Y half in the last Y row. a3 = 1 when neither
   * the Y register nor a pointer was written on a trap, and both pointers moved by 4 when
   * performed. */
  li t0, 4
  mset 0, 5
  mset 4, 5
  pset 4, 18
  li s5, 0
.Lxl1:
  sw zero, 0(s1)
  li a2, SENT
  li a3, SENT
  add s7, s3, s5
  pset 0, 23
  pset 4, 18
.Lxli:
  plxy 12, 13, 0, 0, 3
  pget 14, 0
  pget 15, 4
  li t2, 4
  bgt s5, t2, .Lxlt
  lw t2, 0(s1)
  bnez t2, .Lxlf
  lw t2, 0(s2)
  bne a3, t2, .Lxlf
  addi t2, s7, 4
  bne a4, t2, .Lxlf
  addi t2, s2, 4
  bne a5, t2, .Lxlf
  mv s8, a2
  expect 4, 0, LXM, LXA
  bne s8, a0, .Lxlf
  j .Lxln
.Lxlt:
  lw t2, 0(s1)
  li t6, 4
  bne t2, t6, .Lxlf
  lw t2, 4(s1)
  bne t2, s7, .Lxlf
  lw t2, 8(s1)
  la t6, .Lxli
  bne t2, t6, .Lxlf
  li t6, SENT
  bne a2, t6, .Lxlf
  bne a3, t6, .Lxlf
  bne a4, s7, .Lxlf
  bne a5, s2, .Lxlf
.Lxln:
  addi s5, s5, 1
  li t2, 8
  blt s5, t2, .Lxl1
  j .Lyl
.Lxlf:
  li a0, 4000
  add a0, a0, s5
  j od_exit
.Lyl:
  li s5, 0
.Lyl1:
  sw zero, 0(s1)
  li a2, SENT
  li a3, SENT
  add s7, s4, s5
  pset 0, 8
  pset 4, 23
.Lyli:
  plxy 12, 13, 0, 0, 3
  pget 14, 0
  pget 15, 4
  li t2, 4
  bgt s5, t2, .Lylt
  lw t2, 0(s1)
  bnez t2, .Lylf
  lw t2, 0(s0)
  bne a2, t2, .Lylf
  addi t2, s0, 4
  bne a4, t2, .Lylf
  addi t2, s7, 4
  bne a5, t2, .Lylf
  mv s8, a3
  expect 4, 0, LYM, LYA
  bne s8, a0, .Lylf
  j .Lyln
.Lylt:
  lw t2, 0(s1)
  li t6, 4
  bne t2, t6, .Lylf
  lw t2, 4(s1)
  bne t2, s7, .Lylf
  lw t2, 8(s1)
  la t6, .Lyli
  bne t2, t6, .Lylf
  li t6, SENT
  bne a2, t6, .Lylf
  bne a3, t6, .Lylf
  bne a4, s0, .Lylf
  bne a5, s7, .Lylf
.Lyln:
  addi s5, s5, 1
  li t2, 8
  blt s5, t2, .Lyl1
  j .Lyl_done
.Lylf:
  li a0, 4100
  add a0, a0, s5
  j od_exit
.Lyl_done:
  /* both halves past their ends: the X half is checked first */
  addi t0, s3, 6
  pset 0, 5
  addi t0, s4, 7
  pset 4, 5
  addi t3, s3, 6
  expect_trap "plxy 12, 13, 0, 0, 3", 4, t3, 4200

  /* misaligned loads outside the DTCMs and misaligned stores still trap */
  la s6, handler
  addi t3, s6, 2
  expect_trap "lw a2, 2(s6)", 4, t3, 4300
  li s6, 0x90000000
  addi t3, s6, 6
  expect_trap "lw a2, 6(s6)", 4, t3, 4310
  addi t3, s6, 7
  expect_trap "lh a2, 7(s6)", 4, t3, 4320
  li s6, 0x80300000
  addi t3, s6, 2
  expect_trap "lw a2, 2(s6)", 4, t3, 4330
  addi t3, s0, 6
  expect_trap "sw a2, 6(s0)", 6, t3, 4340
  addi t3, s2, 7
  expect_trap "sh a2, 7(s2)", 6, t3, 4350
  addi t3, s0, 14
  mv t0, t3
  pset 2, 5
  expect_trap "psw 2, 12, 1", 6, t3, 4360
  pget 13, 2
  check_eq a3, t3, 4362
  addi t3, s2, 13
  mv t0, t3
  pset 6, 5
  expect_trap "psh 6, 12, 0", 6, t3, 4370
  pget 13, 6
  check_eq a3, t3, 4372
  /* the rows read before are unchanged (a trapped store writes nothing) */
  li s5, 4
  lw a2, 4(s0)
  expect 4, 0, XM, XA
  check_eq a2, a0, 4380
  lw a2, 8(s0)
  li s5, 8
  expect 4, 0, XM, XA
  check_eq a2, a0, 4381
  lw a2, 4(s2)
  li s5, 4
  expect 4, 0, YM, YA
  check_eq a2, a0, 4382
  lw a2, 8(s2)
  li s5, 8
  expect 4, 0, YM, YA
  check_eq a2, a0, 4383

  /* store-buffer cases, each in its own 24-byte window; loads across window offset 8 */
  sbcase 5000, 0, s0, 0, "lw a2, 0(s7)", 6, 4, 0, sw, 4, 4, 0xa1a2a3a4
  sbcase 5010, 0, s0, 1, "lw a2, 0(s7)", 6, 4, 0, sw, 8, 4, 0xb1b2b3b4
  sbcase 5020, 0, s0, 2, "lw a2, 0(s7)", 5, 4, 0, sw, 4, 4, 0xc1c2c3c4, sw, 8, 4, 0xd1d2d3d4
  sbcase 5030, 0, s0, 3, "lw a2, 0(s7)", 6, 4, 0, sh, 6, 2, 0xe1e2
  sbcase 5040, 0, s0, 4, "lw a2, 0(s7)", 6, 4, 0, sb, 7, 1, 0xf1
  sbcase 5050, 0, s0, 5, "lw a2, 0(s7)", 7, 4, 0, sb, 9, 1, 0x91
  sbcase 5060, 0, s0, 6, "lw a2, 0(s7)", 6, 4, 0, sb, 4, 1, 0x81, sb, 11, 1, 0x82
  sbcase 5070, 0, s0, 7, "lw a2, 0(s7)", 5, 4, 0, sw, 4, 4, 0x71727374, sh, 10, 2, 0x7576
  sbcase 5080, 0, s0, 8, "lh a2, 0(s7)", 7, 2, 1, sb, 7, 1, 0xe7
  sbcase 5090, 0, s0, 9, "lhu a2, 0(s7)", 7, 2, 0, sb, 8, 1, 0xe8
  sbcase 5100, 0, s0, 10, "lw a2, 0(s7)", 6, 4, 0, sw, 8, 4, 0x61626364, sb, 9, 1, 0x69
  sbcase 5110, 0, s0, 11, "flw f1, 0(s7); fmv.x.w a2, f1", 7, 4, 0, sw, 8, 4, 0x51525354, \
    sb, 6, 1, 0x56
  sbcase 5120, 0, s0, 12, "lw a2, 0(s7)", 6, 4, 0, sw, 4, 4, 0x41424344, sb, 9, 1, 0x49
  sbcase 5130, 0, s0, 13, "lh a2, 0(s7)", 7, 2, 1, sb, 7, 1, 0x37, sb, 8, 1, 0xb8
  sbcase 5140, 1, s2, 0, "lw a2, 0(s7)", 6, 4, 0, sw, 8, 4, 0x21222324
  sbcase 5150, 1, s2, 1, "lw a2, 0(s7)", 7, 4, 0, sh, 8, 2, 0x2526, sb, 5, 1, 0x27
  /* PLW post-modified by 4 over a partly covered second word: replayed, the pointer moves
   * once */
  li t0, 4
  mset 2, 5
  addi t0, s0, WIN(14) + 6
  pset 2, 5
  sbcase 5160, 0, s0, 14, "plw 12, 2, 1", 6, 4, 0, sb, 8, 1, 0xc8
  pget 13, 2
  addi t2, s0, WIN(14) + 10
  check_eq a3, t2, 5165
  /* PLH pre-modified by 2 onto a crossing halfword whose first byte is covered */
  li t0, 2
  mset 3, 5
  addi t0, s0, WIN(15) + 5
  pset 3, 5
  sbcase 5170, 0, s0, 15, "plh 12, 3, 2", 7, 2, 1, sb, 7, 1, 0xd7
  pget 13, 3
  addi t2, s0, WIN(15) + 7
  check_eq a3, t2, 5175
  /* PLXY: the X half's first word fully covered, the Y half's second word partly covered
   * (replay); then the X half's second word fully covered and the Y half's first word partly
   * covered. Both pointers post-modified by 4, once. */
  li t0, 4
  mset 1, 5
  mset 5, 5
  addi t0, s0, WIN(16) + 6
  pset 1, 5
  addi t0, s2, WIN(2) + 6
  pset 5, 5
  addi t3, s0, WIN(16) + 4
  addi a5, s2, WIN(2) + 9
  li t4, 0x11121314
  li t5, 0x19
  li a2, SENT
  li a3, SENT
  sw t4, 0(t3)
  sb t5, 0(a5)
  plxy 12, 13, 1, 1, 3
  mval 0, WIN(16) + 6, 4, 0, WIN(16) + 4, 4, 0x11121314, 0, 0, 0
  check a2, EV, 5180
  mval 1, WIN(2) + 6, 4, 0, WIN(2) + 9, 1, 0x19, 0, 0, 0
  check a3, EV, 5181
  pget 13, 1
  addi t2, s0, WIN(16) + 10
  check_eq a3, t2, 5182
  pget 13, 5
  addi t2, s2, WIN(2) + 10
  check_eq a3, t2, 5183
  addi t0, s0, WIN(17) + 7
  pset 1, 5
  addi t0, s2, WIN(3) + 5
  pset 5, 5
  addi t3, s0, WIN(17) + 8
  addi a5, s2, WIN(3) + 4
  li t4, 0x01020304
  li t5, 0x0506
  li a2, SENT
  li a3, SENT
  sw t4, 0(t3)
  sh t5, 0(a5)
  plxy 12, 13, 1, 1, 3
  mval 0, WIN(17) + 7, 4, 0, WIN(17) + 8, 4, 0x01020304, 0, 0, 0
  check a2, EV, 5190
  mval 1, WIN(3) + 5, 4, 0, WIN(3) + 4, 2, 0x0506, 0, 0, 0
  check a3, EV, 5191
  pget 13, 1
  addi t2, s0, WIN(17) + 11
  check_eq a3, t2, 5192
  pget 13, 5
  addi t2, s2, WIN(3) + 9
  check_eq a3, t2, 5193

  mv ra, s10
  .option pop
  pass
