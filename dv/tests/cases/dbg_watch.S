/* Watchpoints at the top level (debug-unit chapter, WP_ADDR, WP_MASK, WP_CTRL and the
 * watchpoint row of the core-side integration), with od_dbg_check_sequence (+dbg_check=watch).
 * At each meeting point the debugger arms one watchpoint; the accesses that follow must halt
 * the core after the matching one retires, with cause watchpoint, the watchpoint's index and
 * DBG_DPC at the next instruction (wp_after_N), the loaded register written and the next
 * instruction not executed; accesses of another kind or address come first and must not halt:
 *   1 an X DTCM load (LOAD);
 *   2 the X word of a dual X/Y load (LOAD), after a store to that word (no halt);
 *   3 the Y word of a dual X/Y load (LOAD and STORE);
 *   4 a store (STORE), after a load of the same word (no halt);
 *   5 a store through a masked address (bits 5:4 masked), after stores that differ in an
 *     unmasked bit (6, then 2: no halt);
 *   6 a byte load (LOAD) of byte 2 of the watched word, after a store to it (no halt);
 *   7 a halfword load matched by every watchpoint of the configuration: the lowest index.
 * The instruction after each access cannot issue in its pair (a dependent instruction or one
 * of slot 0), so the next instruction is the one at wp_after_N. The program then checks every
 * loaded value. */
#include "dbg_check.h"
#include "od_dsp_asm.h"

  dbgc_go_word

  .section .data
  .balign 128
  .globl wblk
wblk:                         /* stores of scenarios 4 to 6 */
  .fill 32, 4, 0
  .globl wx0
wx0:
  .word 0x1111A000
  .word 0x1111A004
  .globl wpx
wpx:
  .word 0x3333C000
  .word 0x3333C004

  .section .ydata, "aw"
  .balign 8
  .globl wy0
wy0:
  .word 0x2222B000
  .word 0x2222B004

TEST_BEGIN
  .option push
  .option norvc
  la s2, wx0
  la s3, wblk
  la s4, wy0
  la s5, wpx
  pset 0, 21                  /* p0 = wpx (X DTCM) */
  pset 4, 20                  /* p4 = wy0 (Y DTCM) */
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li s6, 0
  li s7, 0
  dbgc_sync 1
  lw a0, 0(s2)
  .globl wp_after_1
wp_after_1:
  addi a2, a0, 1
  dbgc_sync 2
  li t3, 0x3333C0DE
  sw t3, 0(s5)
  plxy 10, 11, 0, 0, 0        /* a0 = [p0] = wpx, a1 = [p4] = wy0 */
  .globl wp_after_2
wp_after_2:
  addi a2, a0, 2
  dbgc_sync 3
  plxy 12, 13, 0, 0, 0        /* a2 = [p0], a3 = [p4] = wy0 */
  .globl wp_after_3
wp_after_3:
  addi s6, a3, 3
  dbgc_sync 4
  lw a4, 0(s3)
  li t3, 0x5A5A0004
  sw t3, 0(s3)
  .globl wp_after_4
wp_after_4:
  lw s6, 0x40(s3)
  dbgc_sync 5
  li t3, 0x5A5A0005
  sw t3, 0x40(s3)
  sw t3, 4(s3)
  sw t3, 0x20(s3)
  .globl wp_after_5
wp_after_5:
  lw s6, 4(s3)
  dbgc_sync 6
  li t3, 0x5A5A0006
  sw t3, 8(s3)
  lbu a5, 10(s3)
  .globl wp_after_6
wp_after_6:
  addi s6, a5, 6
  dbgc_sync 7
  lhu a6, 6(s2)
  .globl wp_after_7
wp_after_7:
  addi s7, a6, 7
  dbgc_sync 8
  .option pop
  li t0, 0x3333C0DE
  check_eq a0, t0, 1
  check_eq a2, t0, 3
  li t0, 0x2222B000
  check_eq a1, t0, 2
  check_eq a3, t0, 4
  check a4, 0, 5
  li t0, 0x5A
  check_eq a5, t0, 6
  li t0, 0x1111
  check_eq a6, t0, 7
  addi t0, t0, 7
  check_eq s7, t0, 8
  lw t0, 0(s3)
  check t0, 0x5A5A0004, 9
  lw t0, 0x20(s3)
  check t0, 0x5A5A0005, 10
  pass
