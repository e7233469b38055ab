/* Posted stores through the write queue (timing chapter, "Accesses outside the DTCMs", row
 * "store through the AXI master port or to the ITCM"; Cfg.wq_entries: 4 at npu-control, 2 at
 * sensor-hub). A store enters the queue as it retires, with no stall while the queue has
 * room; with the queue full, E1 stalls until an entry leaves. The AXI memory agent holds AW
 * ready low for HOLD cycles (simulation register axi_slave_ctl word 2), so no entry leaves:
 *   1 wq_entries device stores right after the hold starts: one cycle each (a store's
 *     occupancy; two stores never pair), timed once between two reads of mcycle against the
 *     two reads with nothing between;
 *   1b after the hold ends and the queue has drained (device loads wait for the B responses),
 *     with the write responses delayed by B_LAT cycles (axi_slave_ctl word 1) and
 *     Cfg.axi_max_writes (equal to wq_entries in both configurations) device stores
 *     outstanding, so that the bus interface unit has no write credit and takes nothing from
 *     the queue: wq_entries - 1 device stores, an X DTCM store (not queued), the last device
 *     store: the queue's last entry is taken by a store with no queued store in W ahead of
 *     it; one cycle each as well;
 *   2 wq_entries + 2 more device stores stall until the hold ends: the block takes more than
 *     HOLD / 2 cycles (the cycle at which an entry leaves the queue depends on the bus
 *     interface unit's write path, which the timing chapter does not state, so this block
 *     asserts the stall, not its length);
 * then every stored word reads back through device loads, which wait for the B responses,
 * and the AXI memory agent's counts (+axi_counts) show one write per address, in the
 * device-window totals too. */
#include "od_ext.h"

#define HOLD 300
#define B_LAT 400

  ext_ctl_data

  .data
  .balign 8
dbuf:
  .space 24
  .globl axi_counts
axi_counts:
  .word 18
  .word EXT_DEV + 0x400, 0, 1
  .word EXT_DEV + 0x408, 0, 1
  .word EXT_DEV + 0x410, 0, 1
  .word EXT_DEV + 0x418, 0, 1
  .word EXT_DEV + 0x300, 1, 1
  .word EXT_DEV + 0x308, 1, 1
  .word EXT_DEV + 0x310, 1, 1
  .word EXT_DEV + 0x318, 1, 1
  .word EXT_DEV + 0x100, 2, 1
  .word EXT_DEV + 0x108, 1, 1
  .word EXT_DEV + 0x110, 1, 1
  .word EXT_DEV + 0x118, 1, 1
  .word EXT_DEV + 0x200, 1, 1
  .word EXT_DEV + 0x208, 1, 1
  .word EXT_DEV + 0x210, 1, 1
  .word EXT_DEV + 0x218, 1, 1
  .word EXT_DEV + 0x220, 1, 1
  .word EXT_DEV + 0x228, 1, 1

/* k stores of a2 + i at base + 8 i, timed once into dst */
.macro stores_once dst, base, first, k
  .balign 8
  csrr t0, mcycle
  .set .Li, 0
  .rept \k
  sw a2, \first + 8 * .Li(\base)
  .set .Li, .Li + 1
  .endr
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* block 1b: k - 1 stores at base + 8 i, a DTCM store, the k-th store; timed once into dst */
.macro gap_once dst, base, k
  .balign 8
  csrr t0, mcycle
  .set .Li, 0
  .rept \k - 1
  sw a2, 0x300 + 8 * .Li(\base)
  .set .Li, .Li + 1
  .endr
  sw a2, 16(s3)
  sw a2, 0x300 + 8 * .Li(\base)
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* wq_entries = k: block 1 with k stores, block 1b, block 2 with k + 2 */
.macro wq_case k
  la s3, dbuf
  stores_once s5, s3, 0, 0
  ext_aw_hold HOLD, \k
  stores_once s4, s2, 0x100, \k
  lw t2, 0x100(s2)          /* after the hold and the B responses: the queue is empty */
  ext_b_latency B_LAT
  .set .Li, 0
  .rept \k
  sw a2, 0x400 + 8 * .Li(s2)
  .set .Li, .Li + 1
  .endr
  li t2, 20
8:
  addi t2, t2, -1
  bnez t2, 8b
  gap_once s8, s2, \k
  ext_b_latency 0
  stores_once s6, s2, 0x200, \k + 2
.endm

/* reads back n device words at base + 8 i, all holding a2 */
.macro read_back base, n, code
  .set .Li, 0
  .rept \n
  lw t2, \base + 8 * .Li(s2)
  check_eq t2, a2, \code
  .set .Li, .Li + 1
  .endr
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, EXT_DEV
  li a2, 0x5eed0001
  ext_wq_entries s1
  li t2, 4
  beq s1, t2, 1f
  wq_case 2
  j 2f
1:
  wq_case 4
2:
  add t2, s5, s1
  check_eq s4, t2, 1
  addi t2, t2, 1
  check_eq s8, t2, 9
  li t2, HOLD / 2
  bltu t2, s6, 3f
  fail 2
3:
  read_back 0x100, 2, 3
  read_back 0x300, 2, 10
  li t2, 4
  beq s1, t2, 6f
  sw a2, 0x310(s2)          /* sensor-hub: the counts table's last words, written once here */
  sw a2, 0x318(s2)
  sw a2, 0x410(s2)
  sw a2, 0x418(s2)
6:
  read_back 0x310, 2, 11
  read_back 0x200, 4, 4
  li t2, 4
  bne s1, t2, 4f
  read_back 0x110, 2, 5
  read_back 0x220, 2, 6
  j 5f
4:
  /* sensor-hub: the counts table's other words, written here once each */
  sw a2, 0x110(s2)
  sw a2, 0x118(s2)
  sw a2, 0x220(s2)
  sw a2, 0x228(s2)
  read_back 0x110, 2, 7
  read_back 0x220, 2, 8
5:
  .option pop
  pass
