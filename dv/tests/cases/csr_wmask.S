/* Write masks of the machine CSRs (registers chapter, "CSRs: base core" and the machine CSRs of
 * "CSRs: DSP extension": "Bits not listed read 0 and ignore writes"). Each row of the table
 * writes all ones into one CSR, reads it back, restores the old value and compares the read
 * with the bits the chapter lists for that CSR:
 *   mcause    [31] interrupt, [6:0] code: 0x8000_007F
 *   mstatus   MIE [3], MPIE [7], MPP [12:11] (3 written), FS [14:13], MPRV [17], SD [31]
 *             (FS = 3): 0x8002_7888
 *   misa      writes ignored: 0x4090_1124
 *   mie       MSIE [3], MTIE [7], MEIE [11]: 0x888
 *   mtvec     BASE [31:2], MODE[0]; MODE[1] reads 0: 0xFFFF_FFFD
 *   mcounteren CY [0], IR [2] and bit K of each event counter (hpmcounterK row): 0x5 | H
 *   mstatush  0;  mepc [31:1]: 0xFFFF_FFFE;  mip: writes ignored, MEIP 0 (nothing pending)
 *   mcountinhibit CY [0], IR [2], [K] of each event counter: 0x5 | H
 *   mhpmevent3 [4:0]: 0x1F;  mhpmevent31 and mhpmcounter31 (unimplemented K): 0
 *   SHSTAT    writes other than CMD ignored, CMD 3 does nothing: CAPACITY << 4
 *   SHWSEL    [4:0]: 0x1F;  BUSTO [15:0]: 0xFFFF
 * with H the bits 3 .. 2 + Cfg.hpm_counters (8 counters in npu-control, 4 in sensor-hub) and
 * CAPACITY = Cfg.shadow_depth (4, 2); the configuration is told apart by the interrupt
 * controller's source count (64, 16). mcause comes first. The reference model checks every
 * read too (except the counter's, which it copies from the design). MIE is 0 and the
 * controller off throughout, so the rows of mstatus, mie and mtvec take no interrupt. */
#include "od_test.h"
#include "od_irq.h"

#ifndef OD_CSR_BUSTO
#define OD_CSR_BUSTO 0x7C4
#endif
#define OD_CSR_MHPMEVENT31   0x33F
#define OD_CSR_MHPMCOUNTER31 0xB1F

/* One row: csr written with all ones must read want (a register); the old value is restored.
 * Uses t0, t1, t2. */
.macro wmask_row csr, want, code
  csrr t0, \csr
  li t1, -1
  csrw \csr, t1
  csrr t2, \csr
  csrw \csr, t0
  check_eq t2, \want, \code
.endm

/* The same with a constant (uses t3 too). */
.macro wmask_row_i csr, val, code
  li t3, \val
  wmask_row \csr, t3, \code
.endm

TEST_BEGIN
  /* s2 = H, s3 = CAPACITY << 4 of the configuration */
  li t0, OD_IRQ_BASE + OD_IRQ_INFO
  lw t0, 0(t0)
  andi t0, t0, 0xff
  li s2, 0x7f8              /* counters 3..10 */
  li s3, 4 << OD_SHSTAT_CAPACITY_SHIFT
  li t1, 16
  bne t0, t1, 1f
  li s2, 0x078              /* counters 3..6 */
  li s3, 2 << OD_SHSTAT_CAPACITY_SHIFT
1:
  ori s4, s2, 0x5

  wmask_row_i mcause, 0x8000007F, 1
  wmask_row_i mstatus, 0x80027888, 2
  wmask_row_i misa, 0x40901124, 3
  wmask_row_i mie, 0x00000888, 4
  wmask_row_i mtvec, 0xFFFFFFFD, 5
  wmask_row mcounteren, s4, 6
  wmask_row_i OD_CSR_MSTATUSH, 0, 7
  wmask_row_i mepc, 0xFFFFFFFE, 8
  wmask_row_i mip, 0, 9
  wmask_row OD_CSR_MCOUNTINHIBIT, s4, 10
  wmask_row_i OD_CSR_MHPMEVENT3, 0x1F, 11
  wmask_row_i OD_CSR_MHPMEVENT31, 0, 12
  wmask_row_i OD_CSR_MHPMCOUNTER31, 0, 13
  wmask_row OD_CSR_SHSTAT, s3, 14
  wmask_row_i OD_CSR_SHWSEL, 0x1F, 15
  wmask_row_i OD_CSR_BUSTO, 0xFFFF, 16
  /* a trap's mcause is written by the trap unit as before: an ECALL from M mode */
  la t0, wm_trap
  csrw mtvec, t0
  ecall
  csrr t0, mcause
  check t0, 11, 17
  pass

  .balign 4
wm_trap:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
