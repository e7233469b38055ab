/* Timing of loads through the AXI master port (timing chapter, "Accesses outside the DTCMs",
 * row "load through the AXI master port"): with the load's E1 cycle t, the grant in t + 1,
 * AR accepted at once and a slave latency of L cycles from the AR to the R handshake, the load
 * retires in t + OD_SPEC_AXI_LOAD + L, where the next instruction and a consumer are in E1.
 * The AXI memory agent answers with a fixed latency L that the program sets through its
 * simulation register (axi_slave_ctl word 0), ready at once. Blocks (N copies, time_block):
 *   1 LW of a device word (device window), L = 1, 4 and 16: (OD_SPEC_AXI_LOAD + L) each;
 *   2 LW of a word of the AXI memory (memory attribute), L = 1 and 4: the same;
 *   3 LW of a device word and an SW of the loaded value to the X DTCM (a consumer), L = 4:
 *     the SW in E1 OD_SPEC_AXI_USE_R - OD_SPEC_AXI_RETIRE_R cycles after the load retires,
 *     the next LW a cycle later (slot-0 instructions never pair).
 * The values are checked by the program and the reference model; the AXI memory agent's
 * counts (+axi_counts) must show each device read once per executed load: 3 * N per block,
 * and one more of the word read before the blocks. */
#include "od_ext.h"

#define N 4

  ext_ctl_data

  .data
  .balign 4
  .globl axi_counts
axi_counts:
  .word 4
  .word EXT_DEV + 0, 3 * N, 1
  .word EXT_DEV + 8, 3 * N, 1
  .word EXT_DEV + 16, 3 * N, 1
  .word EXT_DEV + 24, 3 * N + 1, 1

dvar:
  .word 0

  .section .axidata, "aw"
  .balign 8
mem_word:
  .word 0x0badcafe, 0

.macro body_dev0
  lw a1, 0(s2)
.endm
.macro body_dev8
  lw a1, 8(s2)
.endm
.macro body_dev16
  lw a1, 16(s2)
.endm
.macro body_mem
  lw a1, 0(s3)
.endm
.macro body_dev_use
  lw a1, 24(s2)
  sw a1, 0(s4)
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, EXT_DEV
  la s3, mem_word
  la s4, dvar
  li a2, 0x01020304
  sw a2, 0(s2)
  sw a2, 8(s2)
  sw a2, 16(s2)
  sw a2, 24(s2)
  lw t2, 24(s2)             /* after the four B responses: nothing is left to wait for */
  check_eq t2, a2, 12

  ext_rd_latency 1
  time_block s0, body_dev0, N
  check_eq a1, a2, 1
  check s0, (OD_SPEC_AXI_LOAD + 1) * N, 2
  ext_rd_latency 4
  time_block s0, body_dev8, N
  check_eq a1, a2, 3
  check s0, (OD_SPEC_AXI_LOAD + 4) * N, 4
  ext_rd_latency 16
  time_block s0, body_dev16, N
  check_eq a1, a2, 5
  check s0, (OD_SPEC_AXI_LOAD + 16) * N, 6

  li a4, 0x0badcafe
  ext_rd_latency 1
  time_block s0, body_mem, N
  check_eq a1, a4, 7
  check s0, (OD_SPEC_AXI_LOAD + 1) * N, 8
  ext_rd_latency 4
  time_block s0, body_mem, N
  check s0, (OD_SPEC_AXI_LOAD + 4) * N, 9

  time_block s0, body_dev_use, N
  lw t2, 0(s4)
  check_eq t2, a2, 10
  check s0, (OD_SPEC_AXI_LOAD + 4 + OD_SPEC_AXI_USE_R - OD_SPEC_AXI_RETIRE_R + 1) * N, 11
  ext_rd_latency 0
  .option pop
  pass
