/* Device loads behind mispredicted branches are never seen on the AXI master port
 * (programmer's model, "Memory attributes": a device address is read exactly once, by an
 * instruction that retires). Five device words of the testbench's AXI device window
 * (0xA000_0000, device attribute) are each written once, then:
 *   A: N distinct static taken branches (BTB miss: the fall-through is predicted), each with
 *      a device load of D0 right behind it on the wrong path, at distance 1 and 2;
 *   B: an inner loop of L iterations, run M times, whose body loads D1 (executed M * L
 *      times); the back edge is predicted taken at every inner exit, so the wrong path is the
 *      loop top with the load of D1; the fall-through of the back edge holds a jump and a
 *      load of D4, the wrong path while the back edge still misses in the BTB;
 *   C: N distinct static branches on the value of a device load of D2 (0: taken, BTB miss),
 *      each with a load of D3 on the wrong path;
 *   then one load of D0 that does execute.
 * The program checks the loaded values and that no wrong-path instruction retired; the
 * testbench (+axi_counts) checks the AXI memory agent's counts against the table axi_counts:
 * D0 1 read, D1 M * L, D2 N, D3 and D4 none, one write each, and no other device access. */
#include "od_test.h"

/* Device window of the testbench's AXI memory agent. */
#define DEV 0xA0000000
#define N 16
#define M 8
#define L 5

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 5
  .word DEV + 0, 1, 1
  .word DEV + 8, M * L, 1
  .word DEV + 16, N, 1
  .word DEV + 24, 0, 1
  .word DEV + 32, 0, 1

  .text
/* A: taken branch, device load at distance 1 on the wrong path */
.macro wrong_load_d1
  beq zero, zero, .Lt\@
  lw a1, 0(s0)
  addi s9, s9, 1
.Lt\@:
.endm

/* A: taken branch, device load at distance 2 on the wrong path */
.macro wrong_load_d2
  bne s0, zero, .Lt\@
  addi s9, s9, 1
  lw a1, 0(s0)
.Lt\@:
.endm

/* C: branch on a device load (D2 = 0), device load of D3 on the wrong path */
.macro dev_branch
  lw t2, 16(s0)
  addi s10, s10, 1
  beqz t2, .Lt\@
  lw a3, 24(s0)
  addi s9, s9, 1
.Lt\@:
.endm

TEST_BEGIN
  li s0, DEV
  li s9, 0
  li s10, 0
  li s2, 0
  li t0, 0x11111111
  sw t0, 0(s0)
  li t0, 3
  sw t0, 8(s0)
  sw zero, 16(s0)
  li t0, 0x44444444
  sw t0, 24(s0)
  li t0, 0x55555555
  sw t0, 32(s0)

  /* A */
  .rept N / 2
  wrong_load_d1
  wrong_load_d2
  .endr
  check s9, 0, 1

  /* B */
  li s4, M
  li s3, 0
1:
  li t1, L
2:
  lw a2, 8(s0)
  add s2, s2, a2
  addi s3, s3, 1
  addi t1, t1, -1
  bnez t1, 2b
  j 3f
  lw a4, 32(s0)
  addi s9, s9, 1
3:
  addi s4, s4, -1
  bnez s4, 1b
  check s3, M * L, 2
  check s2, 3 * M * L, 3
  check s9, 0, 4

  /* C */
  .rept N
  dev_branch
  .endr
  check s10, N, 5
  check s9, 0, 6

  lw a1, 0(s0)
  li t0, 0x11111111
  check_eq a1, t0, 7
  pass
