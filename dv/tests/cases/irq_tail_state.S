/* A tail-chained handler starts from the interrupted context's flags and accumulators (trap unit
 * page, return and tail-chaining: no pop, the frame's flags and accumulators restored; shadow-
 * stack page: words 9 to 18 of the frame). The thread code writes the four 40-bit accumulators,
 * DSPFLAGS (f0..f7 and the accumulators' Z, N, V), DSPSTAT.SV and DSPXV, and takes a snapshot of
 * them as it reads them (snap: DSPFLAGS, DSPSTAT.SV, then each accumulator's bits 31:0 and 39:8
 * through ACC.EXT; not DSPXV, whose V bit of a register follows every write of that register, so
 * the handlers' own register writes change it). Every handler overwrites all of them before it
 * returns. Phase 1: source 1 (level 6) sets source 2 (level 6, equal) and returns: its MRET tail-
 * chains into source 2, whose handler takes a snapshot that must equal the thread's (code 20 +
 * word). Phase 2: the same with source 3 (level 3, lower). Phase 3: sources 4 to 8 (levels 8 to
 * 12) each set the next, which preempts at once, so the nesting passes the shadow stack's
 * capacity (4, or 2 on sensor-hub) and the library's spill handler moves the oldest frames, the
 * thread's context among them, to memory; source 4's handler sets source 9 (level 7) before it
 * returns: its MRET finds the stack empty and traps to the refill handler, which puts the
 * thread's frame back, and the MRET then tail-chains into source 9, whose snapshot must equal the
 * thread's (code 40 + word: phase 2, 60 + word: phase 3). After each phase the thread's own
 * snapshot equals its first (code base + 10 + word: the frame popped at the chained handler's
 * return), and the log shows the entries and exits in order (codes 80 and up). */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

#define X_T1 6
#define X_T2 7
#define X_T3 28
#define SNAP_WORDS 10

  irq_log_data 40
  OD_SHADOW_SPILL_DATA spill_area, 8

  .section .bss
  .balign 4
snap_thread:
  .space 4 * SNAP_WORDS
snap_chained:
  .space 4 * SNAP_WORDS
snap_after:
  .space 4 * SNAP_WORDS

  .text
  irq_vectors vtab, 10

  .option push
  .option norvc
  OD_SHADOW_SPILL_HANDLER irq_exception

/* Snapshot of the DSP state into the words at t1 (uses t2). */
snap:
  csrr t2, OD_CSR_DSPFLAGS
  sw t2, 0(t1)
  csrr t2, OD_CSR_DSPSTAT
  andi t2, t2, 1            /* SV: the frame holds no RND */
  sw t2, 4(t1)
  .set .Lacc, 0
  .rept 4
  acc_ext X_T2, .Lacc, 0
  sw t2, 8 + 8 * .Lacc(t1)
  acc_ext X_T2, .Lacc, 8
  sw t2, 12 + 8 * .Lacc(t1)
  .set .Lacc, .Lacc + 1
  .endr
  ret

/* Every accumulator, DSPFLAGS, DSPSTAT and DSPXV written from t1 (uses t2, t3). */
clobber:
  .set .Lacc, 0
  .rept 4
  addi t2, t1, 0x111 * (.Lacc + 1)
  acc_wlo .Lacc, X_T2
  addi t3, t1, 0x5a + .Lacc
  acc_whi .Lacc, X_T3
  .set .Lacc, .Lacc + 1
  .endr
  csrw OD_CSR_DSPFLAGS, t1
  csrw OD_CSR_DSPSTAT, t1
  csrw OD_CSR_DSPXV, t1
  ret

/* a0 = 0 if the snapshots at t1 and t3 are equal, else 1 + the first differing word (uses
 * t2, t4, t5). */
snap_cmp:
  li a0, 0
  li t5, SNAP_WORDS
1:
  lw t2, 0(t1)
  lw t4, 0(t3)
  addi a0, a0, 1
  bne t2, t4, 2f
  addi t1, t1, 4
  addi t3, t3, 4
  addi t5, t5, -1
  bnez t5, 1b
  li a0, 0
2:
  ret

/* the handler's part: overwrite the state with pattern n (s9 keeps ra) */
.macro clobber_with n
  mv s9, ra
  li t1, \n
  call clobber
  mv ra, s9
.endm

/* Source 1 sets the source in s8's mask (2 or 3); sources 4 to 7 set the next, which
 * preempts at once, and source 4 also source 9; sources 2, 3 and 9 are the chained
 * handlers: they take the snapshot. Every handler overwrites the state. */
irq_action:
  li t1, 1
  beq a0, t1, act_first
  li t1, 4
  bltu a0, t1, act_chained
  li t1, 9
  beq a0, t1, act_chained
  li t1, 8
  beq a0, t1, act_last
  li t1, OD_IRQ_BASE + OD_IRQ_IPSET(0)
  li t2, 2
  sll t2, t2, a0
  sw t2, 0(t1)
  .rept 16
  nop
  .endr
  li t1, 4
  bne a0, t1, 1f
  irq_set 9
1:
  clobber_with 0x3c0
  ret
act_last:
  clobber_with 0x2a5
  ret
act_first:
  li t1, OD_IRQ_BASE + OD_IRQ_IPSET(0)
  sw s8, 0(t1)
  clobber_with 0x155
  ret
act_chained:
  mv s9, ra
  la t1, snap_chained
  call snap
  li t1, 0x0f3
  call clobber
  mv ra, s9
  ret
  .option pop

/* One phase: request src, wait, then compare the chained handler's snapshot and the
 * thread's own with the thread's first (codes code + word, code + 10 + word). */
.macro phase src, code
  la t1, snap_chained
  li t2, SNAP_WORDS
.Lz\@:
  sw zero, 0(t1)
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, .Lz\@
  irq_log_reset
  irq_set \src
  li t0, 3000
.Lw\@:
  addi t0, t0, -1
  bnez t0, .Lw\@
  la t1, snap_after
  call snap
  la t1, snap_chained
  la t3, snap_thread
  call snap_cmp
  beqz a0, .Lc\@
  addi a0, a0, \code - 1
  j od_exit
.Lc\@:
  la t1, snap_after
  la t3, snap_thread
  call snap_cmp
  beqz a0, .Ld\@
  addi a0, a0, \code + 9
  j od_exit
.Ld\@:
.endm

TEST_BEGIN
  .option push
  .option norvc
  OD_SHADOW_SPILL_INIT spill_area
  irq_edge 1, 6
  irq_edge 2, 6
  irq_edge 3, 3
  irq_edge 4, 8
  irq_edge 5, 9
  irq_edge 6, 10
  irq_edge 7, 11
  irq_edge 8, 12
  irq_edge 9, 7
  irq_on vtab
  /* the thread's state: accumulators with bits in 39:32, flags of every kind set */
  li t1, 0x7d5
  call clobber
  la t1, snap_thread
  call snap
  /* phase 1: chained into an equal level */
  li s8, 1 << 2
  phase 1, 20
  check_log 0, (LOG_ENTER | 1), 80
  check_log 1, (LOG_EXIT | 1), 81
  check_log 2, (LOG_ENTER | 2), 82
  check_log 3, (LOG_EXIT | 2), 83
  check_log_len 4, 84
  /* phase 2: chained into a lower level */
  li s8, 1 << 3
  phase 1, 40
  check_log 0, (LOG_ENTER | 1), 85
  check_log 1, (LOG_EXIT | 1), 86
  check_log 2, (LOG_ENTER | 3), 87
  check_log 3, (LOG_EXIT | 3), 88
  check_log_len 4, 89
  /* phase 3: the thread's frame spilled and refilled before the chain */
  phase 4, 60
  check_log 0, (LOG_ENTER | 4), 90
  check_log 1, (LOG_ENTER | 5), 91
  check_log 4, (LOG_ENTER | 8), 92
  check_log 5, (LOG_EXIT | 8), 93
  check_log 9, (LOG_EXIT | 4), 94
  check_log 10, (LOG_ENTER | 9), 95
  check_log 11, (LOG_EXIT | 9), 96
  check_log_len 12, 97
  csrr t0, OD_CSR_SHSTAT
  li t1, ~(0xf << OD_SHSTAT_CAPACITY_SHIFT)
  and t0, t0, t1
  check t0, 0, 98
  .option pop
  pass
