/* Timing of loads from the core-local peripheral region (timing chapter, "Accesses outside
 * the DTCMs", rows "load from the peripheral region" and "load after a store outside the
 * DTCMs"). With the load's E1 cycle t: request in t + 1, data in the W register in t + 2,
 * retirement in t + 3, where the next instruction and a consumer are in E1. Blocks (N copies
 * each, time_block), the register SRC_CFG(3) of the interrupt controller:
 *   1 LW: back to back, OD_SPEC_PERIPH_B2B cycles each;
 *   2 LW paired with an independent ADDI (slot 1): the ADDI waits and retires with the load,
 *     OD_SPEC_PERIPH_B2B cycles each;
 *   3 LW and a consumer ADD: the ADD is in E1 in t + OD_SPEC_PERIPH_NEXT, paired with the
 *     next block's LW (the older instruction may take either slot; the LW writes a register
 *     the ADD reads, which a pair allows), so OD_SPEC_PERIPH_NEXT cycles per block;
 *   4 the same block with the load from the X DTCM: the consumer and the next LW in
 *     t + OD_SPEC_L_LOAD (the calibration of block 3's pairing, a rule this RTL has too);
 *   5 SW of SRC_CFG(5), then LW of SRC_CFG(3): the load's request waits while the store is in
 *     W (OD_SPEC_STORE_EXT_WAIT cycle), so the next SW is in E1 in
 *     t + OD_SPEC_PERIPH_NEXT + OD_SPEC_STORE_EXT_WAIT, t the load's E1 cycle.
 * The loaded values are checked by the program and by the reference model. */
#include "od_ext.h"

#define N 8
#define CFG_VALUE 0x00350045
#define CFG5_VALUE 0x00000002

  .data
  .balign 8
dword:
  .word 0x13572468, 0

.macro body_periph_load
  lw a1, 0(s2)
.endm

.macro body_periph_pair
  lw a1, 0(s2)
  addi t4, t4, 1
.endm

.macro body_periph_use
  lw a1, 0(s2)
  add a3, a1, a1
.endm

.macro body_dtcm_use
  lw a1, 0(s4)
  add a3, a1, a1
.endm

.macro body_store_load
  sw a4, 0(s3)
  lw a1, 0(s2)
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, OD_IRQ_BASE + OD_IRQ_SRC_CFG(3)
  li s3, OD_IRQ_BASE + OD_IRQ_SRC_CFG(5)
  la s4, dword
  li a2, CFG_VALUE
  li a4, CFG5_VALUE
  sw a2, 0(s2)
  lw a1, 0(s2)
  check_eq a1, a2, 1

  li a1, 0
  time_block s0, body_periph_load, N
  check_eq a1, a2, 2
  check s0, OD_SPEC_PERIPH_B2B * N, 3

  li t4, 0
  time_block s0, body_periph_pair, N
  check t4, 3 * N, 4
  check s0, OD_SPEC_PERIPH_B2B * N, 5

  time_block s0, body_periph_use, N
  add t2, a2, a2
  check_eq a3, t2, 6
  check s0, OD_SPEC_PERIPH_NEXT * N, 7

  time_block s0, body_dtcm_use, N
  check s0, OD_SPEC_L_LOAD * N, 8

  time_block s0, body_store_load, N
  check_eq a1, a2, 9
  lw t2, 0(s3)
  check t2, CFG5_VALUE, 10
  check s0, (1 + OD_SPEC_PERIPH_NEXT + OD_SPEC_STORE_EXT_WAIT) * N, 11
  .option pop
  pass
