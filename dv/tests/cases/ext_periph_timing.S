/* Timing of loads from the core-local peripheral region (timing chapter, "Accesses outside
 * the DTCMs", rows "load from the peripheral region" and "load after a store outside the
 * DTCMs"). With the load's E1 cycle t: request in t + 1, data in the W register in t + 2,
 * retirement in t + 3. Blocks (N copies each, time_block), the register SRC_CFG(3) of the
 * interrupt controller:
 *   1 LW: back to back, OD_SPEC_PERIPH_B2B cycles each;
 *   2 LW paired with an independent ADDI (slot 1): the ADDI waits and retires with the load,
 *     OD_SPEC_PERIPH_B2B cycles each;
 *   3 LW and an SW of the loaded value to the X DTCM (a consumer: store data is an E1
 *     operand): the SW in E1 in t + OD_SPEC_PERIPH_USE, the next LW a cycle later (both are
 *     slot-0 instructions, so they never pair);
 *   4 the same block with the load from the X DTCM: the SW in t + OD_SPEC_L_LOAD, the next LW
 *     a cycle later (the calibration of block 3's issue, a rule this RTL has too);
 *   5 SW of SRC_CFG(5), then LW of SRC_CFG(3): the load's request, in the store's W cycle
 *     without the store, leaves OD_SPEC_PSTORE_PLOAD cycles later, so the next SW is in E1
 *     in t + OD_SPEC_PERIPH_B2B + OD_SPEC_PSTORE_PLOAD, t the load's E1 cycle.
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
  sw a1, 4(s4)
.endm

.macro body_dtcm_use
  lw a1, 0(s4)
  sw a1, 4(s4)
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
  lw t2, 4(s4)
  check_eq t2, a2, 6
  check s0, (OD_SPEC_PERIPH_USE + 1) * N, 7

  time_block s0, body_dtcm_use, N
  check s0, (OD_SPEC_L_LOAD + 1) * N, 8

  time_block s0, body_store_load, N
  check_eq a1, a2, 9
  lw t2, 0(s3)
  check t2, CFG5_VALUE, 10
  check s0, (1 + OD_SPEC_PERIPH_B2B + OD_SPEC_PSTORE_PLOAD) * N, 11
  .option pop
  pass
