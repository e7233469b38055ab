/* Pointer loads and stores through the AXI master port (programmer's model, memory map; DSP
 * extension, address modes): performed at W like every access outside the TCMs, each updates
 * its pointer once when it retires, and the next instruction sees the new pointer:
 *   1. PLW with post-modify over four words of .axidata, PGET right after the last one, and a
 *      PLW right after each PLW (no instruction between them);
 *   2. PLH with pre-modify;
 *   3. PSW with post-modify and PSH with pre-modify into .axidata, read back by LW;
 *   4. PLW through a modulo pointer that wraps to its base;
 *   5. PLW with post-modify of an address the AXI memory answers with an error: a precise load
 *      access fault (cause 5) that writes neither the destination nor the pointer.
 * Expected values follow from the table and the stored values. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define AXI_ERR_ADDR 0x90010000

  .section .axidata, "aw"
  .balign 8
atab:
  .word 0x10000001, 0x20000002, 0x30000003, 0x40000004
abuf:
  .space 16

  .text
  .balign 4
  od_skip_handler handler

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  /* 1. linear post-modify, back to back, PGET right after */
  la t0, atab
  pset 0, 5
  li t1, 4
  mset 0, 6
  pmode 0, 0
  plw 12, 0, 1                       /* a2 = [p0], p0 += 4 */
  plw 13, 0, 1                       /* a3 = [p0], p0 += 4 */
  plw 14, 0, 1
  plw 15, 0, 1
  pget 16, 0                         /* a6 = p0 */
  check a2, 0x10000001, 1
  check a3, 0x20000002, 2
  check a4, 0x30000003, 3
  check a5, 0x40000004, 4
  addi t2, t0, 16
  check_eq a6, t2, 5
  /* 2. PLH with pre-modify: the upper half of word 1, then the lower half of word 2 */
  li t1, 6
  mset 1, 6
  pset 1, 5
  pmode 1, 0
  plh 12, 1, 2                       /* p1 += 6, then [p1] */
  li t1, 2
  mset 1, 6
  plh 13, 1, 2
  pget 14, 1
  check a2, 0x2000, 6
  check a3, 0x0003, 7
  addi t2, t0, 8
  check_eq a4, t2, 8
  /* 3. PSW with post-modify, PSH with pre-modify, read back */
  la s0, abuf
  li t1, 4
  mset 2, 6
  pset 2, 8
  pmode 2, 0
  li t3, 0x5a5a0001
  psw 2, 28, 1
  li t3, 0x5a5a0002
  psw 2, 28, 1
  pget 12, 2
  addi t2, s0, 8
  check_eq a2, t2, 9
  li t1, 2
  mset 2, 6
  li t3, 0x7777
  psh 2, 28, 2                       /* p2 += 2, then [p2] = 0x7777 */
  psh 2, 28, 2
  pget 12, 2
  addi t2, s0, 12
  check_eq a2, t2, 10
  lw a2, 0(s0)
  check a2, 0x5a5a0001, 11
  lw a2, 4(s0)
  check a2, 0x5a5a0002, 12
  lhu a2, 10(s0)
  check a2, 0x7777, 13
  lhu a2, 12(s0)
  check a2, 0x7777, 14
  /* 4. modulo pointer over two words: w0, w1, w0 */
  pset 3, 5
  bset 3, 5
  li t1, 8
  lset 3, 6
  li t1, 4
  mset 3, 6
  li t1, 1
  pmode 3, 6
  li s2, 0
  plw 12, 3, 1
  add s2, s2, a2
  plw 12, 3, 1
  add s2, s2, a2
  plw 12, 3, 1
  add s2, s2, a2
  pget 13, 3
  check s2, 2 * 0x10000001 + 0x20000002, 15
  addi t2, t0, 4
  check_eq a3, t2, 16
  /* 5. an error response: precise fault, destination and pointer unchanged */
  li t0, AXI_ERR_ADDR
  pset 4, 5
  li t1, 4
  mset 4, 6
  pmode 4, 0
  li a2, 0x1234
  li s11, 0
  plw 12, 4, 1
  pget 13, 4
  check s11, 5, 17
  check a2, 0x1234, 18
  li t2, AXI_ERR_ADDR
  check_eq a3, t2, 19
  /* the pointer then works: the next access faults at the same address */
  li s11, 0
  plw 12, 4, 0
  check s11, 5, 20
  .option pop
  pass
