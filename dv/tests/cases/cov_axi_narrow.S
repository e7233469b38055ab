/* A program under AXI slave traffic with narrow transfers and WRAP bursts
 * (+axi_traffic=incr +axi_traffic_narrow: INCR bursts of the traffic generator into the upper
 * half of the Y DTCM, and on one slot INCR transfers of 1, 2 and 4 bytes and WRAP bursts of
 * 8- and 4-byte beats, each checked against an image of the slot by the AXI address rules;
 * the generator's errors fail the run). The program meanwhile updates words and bytes in the
 * lower half of the Y DTCM, in both banks, so the slave's read-merge-writes meet core loads
 * and store drains: for i = 0 .. N - 1, word[i % 16] += i and byte[i % 8] += 1. Expected
 * (M = N / 16): sum of i = N (N - 1) / 2, word[k] = 16 M (M - 1) / 2 + k M, byte[k] = N / 8
 * (mod 256). */
#include "od_test.h"

#define M 256
#define N (16 * M)

  .section .ydata, "aw"
  .balign 8
words:
  .fill 16, 4, 0
bytes:
  .fill 8, 1, 0

  .text
TEST_BEGIN
  la s3, words
  la s5, bytes
  li s0, 0
  li s1, 0
  li s4, N
1:
  andi t0, s0, 15
  slli t0, t0, 2
  add t0, t0, s3
  lw t1, 0(t0)
  add t1, t1, s0
  sw t1, 0(t0)
  andi t2, s0, 7
  add t2, t2, s5
  lbu t3, 0(t2)
  addi t3, t3, 1
  sb t3, 0(t2)
  add s1, s1, s0
  addi s0, s0, 1
  blt s0, s4, 1b
  check s1, (N * (N - 1) / 2), 1
  lw t1, 0(s3)
  check t1, (16 * M * (M - 1) / 2), 2
  lw t1, 60(s3)
  check t1, (16 * M * (M - 1) / 2 + 15 * M), 3
  lbu t1, 0(s5)
  check t1, ((N / 8) & 0xff), 4
  lbu t1, 7(s5)
  check t1, ((N / 8) & 0xff), 5
  pass
