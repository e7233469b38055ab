/* Code running from the memory behind the AXI master port (section .axidata, fetched through
 * the bus interface unit; fetch page). The same kernel, a loop of a load from the AXI memory
 * and 41 ALU instructions of mixed 16-bit and 32-bit encodings and a backward branch, is linked once into the ITCM and
 * once into the AXI memory; both copies run for ITERS iterations from the same inputs and
 * their results must be equal (the ITCM copy is the reference). The AXI copy runs twice, so
 * the second run is measured with its lines fetched again (there is no instruction cache):
 * bench_report leaves its cycles and instructions (mcycle and minstret around the call), the
 * result and the instructions of one iteration, which make bench prints as the fetch
 * throughput from AXI memory. Run with the memory's default latency and with random latency,
 * backpressure and out-of-order responses: a data read and the fetch reads in flight
 * (tests.list). */
#include "od_test.h"

#define ITERS 16

/* a1, a2 = f(a1, a2, the AXI memory word at s9) over a0 iterations; 44 instructions per
 * iteration */
.macro kernel name
  .balign 8
\name:
1:
  lw a4, 0(s9)
  add a2, a2, a4
  .rept 5
  c.addi a1, 3
  xor a2, a2, a1
  c.slli a1, 1
  add a2, a2, a0
  c.srli a1, 1
  sub a1, a1, a2
  c.mv a3, a2
  or a1, a1, a3
  .endr
  addi a0, a0, -1
  bnez a0, 1b
  ret
.endm

  .section .axidata, "awx"
  .balign 8
axi_word:
  .word 0x13579bdf
  kernel axi_kernel

  .text
  kernel itcm_kernel

TEST_BEGIN
  .option push
  .option norvc
  la s9, axi_word
  li a0, ITERS
  li a1, 0x1234
  li a2, 0x5678
  call itcm_kernel
  mv s2, a1
  mv s3, a2
  li a0, ITERS
  li a1, 0x1234
  li a2, 0x5678
  call axi_kernel
  check_eq a1, s2, 1
  check_eq a2, s3, 2
  li a0, ITERS
  li a1, 0x1234
  li a2, 0x5678
  csrr s4, mcycle
  csrr s5, minstret
  call axi_kernel
  csrr s6, mcycle
  csrr s7, minstret
  check_eq a1, s2, 3
  check_eq a2, s3, 4
  sub s6, s6, s4
  sub s7, s7, s5
  li s8, 44
  .globl bench_report
bench_report:
  mv t0, s6
  mv t1, s7
  mv t2, s2
  mv t3, s8
  .option pop
  pass
