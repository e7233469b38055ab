/* Error responses and out-of-order responses together on the AXI master port: a loop that
 * runs from the AXI memory (fetch reads, ARID 0) loads two good words and one address outside
 * the AXI memory's window (SLVERR) per iteration (data reads, ARID 1), so that with
 * +axi_mem_ooo the memory agent answers fetch and data reads in either order. Each error
 * load is a precise load access fault (cause 5, mtval the address, its destination
 * unchanged); the handler counts it and returns past the load. Checks: the sum of the good
 * words, the count of faults, mcause and mtval of the last one, the untouched destination. */
#include "od_test.h"

#define AXI_ERR_ADDR 0x90010000
#define N 24

  .option norvc

  .section .axidata, "awx"
  .balign 8
axi_words:
  .word 0x00000101, 0x00010000, 0, 0
  .balign 8
/* a0 = iterations; returns a0 = sum of the good words loaded */
axi_loop:
  li t0, 0
  la t1, axi_words
  li t2, AXI_ERR_ADDR
1:
  lw t3, 0(t1)
  add t0, t0, t3
  lw t4, 4(t2)
  lw t3, 4(t1)
  add t0, t0, t3
  addi a0, a0, -1
  bnez a0, 1b
  mv a0, t0
  ret

  .text
  .balign 4
handler:
  csrr s2, mcause
  csrr s3, mtval
  addi s10, s10, 1
  csrr s4, mepc
  addi s4, s4, 4
  csrw mepc, s4
  mret

TEST_BEGIN
  addi sp, sp, -16
  sw ra, 12(sp)
  la t0, handler
  csrw mtvec, t0
  li s10, 0
  li t4, 0x5a5a5a5a
  li a0, N
  call axi_loop
  check a0, N * 0x00010101, 1
  check s10, N, 2
  check s2, 5, 3
  check s3, AXI_ERR_ADDR + 4, 4
  check t4, 0x5a5a5a5a, 5
  lw ra, 12(sp)
  addi sp, sp, 16
  pass
