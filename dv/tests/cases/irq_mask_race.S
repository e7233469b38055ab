/* The masking sequence against a request that races the decision (trap unit page: the
 * winner presented at a decision may be two cycles stale; to be certain a source is no
 * longer entered, software writes the disable and then loads any controller register, and
 * an entry taken before that load retires comes before it: mepc at or before the load).
 * Edge source 2 (level 5) is requested through the pins (od_irq_latency_meter, irq_lat_go,
 * not timed) d cycles after a store, for d = 0 to 24, so that its synchronized request falls
 * on every cycle around the disable; the program then writes the disable, loads IC_STATUS
 * (mask_load) and runs 40 NOPs. Two disables: IE = 0 (the source's enable bit) and
 * IC_CTRL.THRESH = 15 (every level held back). The handler records its entries and their
 * mepc: an entry whose mepc lies after mask_load fails (code 10 + d for IE, 40 + d for the
 * threshold). Then the pending bit is cleared (IPCLR) and the source enabled again; the
 * handler's entries must sum to at most one per case (codes 2, 3). */
#include "od_irq_test.h"
#include "od_irq_lat.h"

#define DMAX 24

  .option norvc
  .option norelax

  irq_lat_data 0

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  j bad
  j bad
  j h2                      /* source 2 */
bad:
  fail 99

/* counts in s10, the last mepc in s9; no other register */
h2:
  addi s10, s10, 1
  csrr s9, mepc
  mret

/* One case: request d cycles after the store to irq_lat_go (s4: the request word with d),
 * then the disable (s6 = its register address, s7 = its value), the load, and the check of a
 * late entry; a0 = 0, or 1 after a late entry. Then cleared and enabled again (s3). */
mask_fn:
  li s9, 0
  sw s4, 0(s5)
  .rept 16
  nop
  .endr
  sw s7, 0(s6)              /* the disable */
  lw t1, 0(s8)              /* IC_STATUS: the masking load */
mask_load:
  .rept 40
  nop
  .endr
  li a0, 0
  la t2, mask_load
  bltu s9, t2, 1f           /* no entry (s9 = 0) or one at or before the load */
  li a0, 1
1:
  li t0, OD_IRQ_BASE + OD_IRQ_IPCLR(0)
  li t1, 1 << 2
  sw t1, 0(t0)
  sw s3, 0(s6)              /* enabled again */
  lw t1, 0(s8)
  ret

/* d = 0..DMAX; fails with code + d at a late entry */
.macro mask_sweep code
  li s2, 0
.Ls\@:
  slli s4, s2, 16
  ori s4, s4, IRQ_LAT_GO(2, IRQ_LAT_NONE, 0)
  call mask_fn
  beqz a0, .Lc\@
  addi a0, s2, \code
  j od_exit
.Lc\@:
  addi s2, s2, 1
  li t0, DMAX + 1
  bltu s2, t0, .Ls\@
.endm

TEST_BEGIN
  li s10, 0
  irq_edge 2, 5
  irq_on vtab
  la s5, irq_lat_go
  li s8, OD_IRQ_BASE + OD_IRQ_STATUS
  /* IE = 0 */
  li s6, OD_IRQ_BASE + OD_IRQ_IE(0)
  li s7, 0
  li s3, 1 << 2
  mask_sweep 10
  li t0, DMAX + 1
  bgtu s10, t0, 1f
  /* the threshold */
  li s10, 0
  li s6, OD_IRQ_BASE + OD_IRQ_CTRL
  li s7, OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(15)
  li s3, OD_IRQ_CTRL_EN
  mask_sweep 40
  li t0, DMAX + 1
  bgtu s10, t0, 2f
  pass
1:
  fail 2
2:
  fail 3
