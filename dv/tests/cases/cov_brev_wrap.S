/* Bit-reversed post-modify over a whole pass and back to the base (DSP-extension chapter,
 * pointer update, mode 2, and its worked example): an 8-word buffer at b3 (a multiple of
 * 32), b3 set with BSET, l3 = 32, m3 = 16, p3 = b3. Nine PLW with post-modify must read word
 * indices 0, 4, 2, 6, 1, 5, 3, 7, 0, and after the eighth the pointer is b3 again (the
 * carry out of bit 2 is discarded); the same with PLH (e = 1: a 16-point buffer of
 * halfwords) from b3 must read halfword indices 0, 8, 4, 12, 2, 10, 6, 14 and leave p3 at
 * halfword 1, and 16 PLH must bring it back to b3. Only bits [k-1:e] of m are added, so the
 * same passes with m3 = 19 (PLW, e = 2) and m3 = 17 (PLH, e = 1) must visit the same orders
 * and return to b3 (the byte-granular sum of the pointer unit then returns to b exactly at
 * the end of a pass). Expected values from the example's order. */
#include "od_dsp_asm.h"
#include "od_test.h"

  .data
  .balign 32
buf:
  .hword 0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007
  .hword 0x1008, 0x1009, 0x100a, 0x100b, 0x100c, 0x100d, 0x100e, 0x100f

  .text
/* PLW or PLH (kind) with post-modify from p3 into a1; a1 must be val. */
.macro brev_load kind, val, code
  \kind 11, 3, 1
  check a1, \val, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, buf
  li t0, 32
  li t1, 16
  li t2, 2
  pset 3, 18
  bset 3, 18
  lset 3, 5
  mset 3, 6
  pmode 3, 7
  /* words: index i holds halfwords 2i, 2i + 1 */
  brev_load plw, 0x10011000, 1
  brev_load plw, 0x10091008, 2
  brev_load plw, 0x10051004, 3
  brev_load plw, 0x100d100c, 4
  brev_load plw, 0x10031002, 5
  brev_load plw, 0x100b100a, 6
  brev_load plw, 0x10071006, 7
  brev_load plw, 0x100f100e, 8
  pget 12, 3
  check_eq a2, s2, 9
  brev_load plw, 0x10011000, 10
  pset 3, 18
  brev_load plh, 0x1000, 20
  brev_load plh, 0x1008, 21
  brev_load plh, 0x1004, 22
  brev_load plh, 0x100c, 23
  brev_load plh, 0x1002, 24
  brev_load plh, 0x100a, 25
  brev_load plh, 0x1006, 26
  brev_load plh, 0x100e, 27
  pget 12, 3
  addi a3, s2, 2
  check_eq a2, a3, 28
  .rept 8
  plh 11, 3, 1
  .endr
  pget 12, 3
  check_eq a2, s2, 29
  /* m3 = 19 for words, 17 for halfwords: bits below e of m are not added */
  li t1, 19
  mset 3, 6
  pset 3, 18
  brev_load plw, 0x10011000, 31
  brev_load plw, 0x10091008, 32
  brev_load plw, 0x10051004, 33
  brev_load plw, 0x100d100c, 34
  brev_load plw, 0x10031002, 35
  brev_load plw, 0x100b100a, 36
  brev_load plw, 0x10071006, 37
  brev_load plw, 0x100f100e, 38
  pget 12, 3
  check_eq a2, s2, 39
  li t1, 17
  mset 3, 6
  brev_load plh, 0x1000, 41
  brev_load plh, 0x1008, 42
  brev_load plh, 0x1004, 43
  brev_load plh, 0x100c, 44
  brev_load plh, 0x1002, 45
  brev_load plh, 0x100a, 46
  brev_load plh, 0x1006, 47
  brev_load plh, 0x100e, 48
  .rept 8
  plh 11, 3, 1
  .endr
  pget 12, 3
  check_eq a2, s2, 49
  .option pop
  pass
