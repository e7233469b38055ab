/* LBCTL (registers chapter: [0] LOCK RW lock-on-fill, [1] UNLOCK_ALL W1 clears every line's
 * lock bit, [2] NOFILL RW misses do not allocate and hits are still served, [23:16] LOCKED RO
 * the number of lines with the lock bit set; DSP-extension chapter, "Loop-buffer lock and
 * unlock": LB.LOCK sets LOCK, LB.UNLOCK clears LOCK and every lock bit, an LBCTL write has the
 * same bits by CSR). Expected values are the chapters'; the reference model takes the design's
 * LOCKED field of an LBCTL read and compares every other bit, so LOCKED is judged here.
 *
 * Read-back, with the loop buffer empty (nothing before main runs a hardware loop or locks):
 * LOCK and NOFILL by CSRRW, CSRRS and CSRRC, LB.LOCK and LB.UNLOCK leaving NOFILL, UNLOCK_ALL
 * and the bits the chapter does not list reading 0, LOCKED not written. LOCK is set there only
 * with NOFILL, so no line is allocated and LOCKED reads 0.
 *
 * Locked lines: each pass function (lb_pass) is a hardware loop of COUNT iterations over the
 * four 8-byte lines r0..r3 (the LP.SETUP in r0, the body from r0 + 4 to the last halfword of
 * r3). Its first instruction after the LBCTL write w1 (the last word of the line before r0)
 * is LP.SETUP, so with LOCK written by w1 the lines filled and executed from then on are
 * r0..r3. The body writes LBCTL again in every iteration (CSRRW, the old value into a4): LOCK
 * as w1 wrote it while iterations are left, off in the last one; eight instructions of r2 and
 * r3 follow that write, so the younger instructions that issue before its refetch (at most
 * two per cycle in E1 and E2 and in its W cycle) are in the loop's own lines, and no line
 * after the body is executed while LOCK is on. The lines before w1 are fetched with LOCK off
 * and no hardware loop active, so they are never filled. A pass with LOCK from an empty or
 * unlocked buffer thus leaves LOCKED = 4 (the read in the last iteration: LOCKED = 4 and LOCK)
 * and LOCK off. 4 lines are below both configurations' buffers (32 lines, 4-way, 8 sets;
 * sensor-hub 8 lines, 2-way, 4 sets: one way of each set).
 *
 * Hits and misses do not change a cycle count (loop-buffer page), so the testbench counts
 * ITCM reads of each pass function's lines in given passes (table lb_passes,
 * od_lb_pass_monitor): a pass that must hit reads none of them, a pass that must not be
 * allocated reads each line in every iteration (COUNT times at least).
 *   L1: locked pass (LOCKED = 4); an LBCTL write of UNLOCK_ALL (LOCKED = 0); a pass without
 *       LOCK hits on every line (the lines stayed valid) and locks none.
 *   L2: the same with LB.UNLOCK for the unlock.
 *   L3: locked pass (LOCKED = 4). Then with NOFILL set, L4, a loop not in the buffer, runs
 *       with LOCK: its lines are not allocated, so LOCKED stays 4 and every iteration reads
 *       its lines from the ITCM, in its first pass and in a second one; L3, in the buffer,
 *       still hits with NOFILL set. Finally UNLOCK_ALL with NOFILL off: LBCTL reads 0. */
#include "od_hwloop_asm.h"

#define COUNT 4
#define ONES 15                   /* COUNT ones: bit 0 of a1 >> k is 1 for k < COUNT */
#define LINES_BYTES 32            /* r0..r3 */
#define LBCTL_LOCK 0x1
#define LBCTL_UNLOCK_ALL 0x2
#define LBCTL_NOFILL 0x4
#define LOCKED_4 0x00040000       /* LOCKED = 4 */
#define ANY 0xffffffff
#define X_T1 6

/* Pass function NAME: a2 = LOCK during the pass (0 or LBCTL_LOCK), a3 = the rest of LBCTL
 * (0 or LBCTL_NOFILL); LBCTL is a2 | a3 from w1 to the last iteration's write and a3 after
 * it; a4 = LBCTL read by the last iteration's write; s2 += 8 per iteration. */
.macro lb_pass name
  .balign 8
\name:
  c.mv a5, a2
  c.or a5, a3
  c.nop
  c.nop
  c.li t1, COUNT
  c.li a1, ONES
\name\()_w1:
  csrw OD_CSR_LBCTL, a5
\name\()_r0:
  lp_setup 0, X_T1, \name\()_last
  c.srli a1, 1
  c.mv a0, a1
  c.and a0, a2
  c.or a0, a3
  csrrw a4, OD_CSR_LBCTL, a0
  c.addi s2, 1
  c.addi s2, 1
  c.addi s2, 1
  c.addi s2, 1
  c.addi s2, 1
  c.addi s2, 1
  c.addi s2, 1
\name\()_last:
  c.addi s2, 1
\name\()_ret:
  ret
.endm

/* Runs pass function NAME with a2 = LOCK, a3 = REST. */
.macro run name, lock, rest
  li a2, \lock
  li a3, \rest
  call \name
.endm

/* Entry of lb_passes: the OCC-th pass of NAME, reads of each of its lines from MIN to MAX. */
.macro pass_entry name, occ, min, max
  .word \name\()_w1, \name\()_ret, \occ, \name\()_r0, \name\()_r0 + LINES_BYTES, \min, \max
.endm

  .data
  .balign 4
  .globl lb_passes
lb_passes:
  .word 7
  pass_entry l1, 1, 1, ANY        /* first pass: its lines come from the ITCM */
  pass_entry l1, 2, 0, 0          /* after UNLOCK_ALL: every line hits */
  pass_entry l2, 2, 0, 0          /* after LB.UNLOCK: every line hits */
  pass_entry l3, 1, 1, ANY
  pass_entry l4, 1, COUNT, ANY    /* NOFILL: every line read in every iteration */
  pass_entry l4, 2, COUNT, ANY    /* NOFILL, second pass: the same */
  pass_entry l3, 2, 0, 0          /* NOFILL: the loop in the buffer still hits */

  .text
TEST_BEGIN
  .option push
  .option norvc
  li s2, 0

  /* read-back */
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 1                  /* reset value */
  csrwi OD_CSR_LBCTL, LBCTL_NOFILL
  csrr t0, OD_CSR_LBCTL
  check t0, LBCTL_NOFILL, 2
  csrsi OD_CSR_LBCTL, LBCTL_LOCK
  csrr t0, OD_CSR_LBCTL
  check t0, (LBCTL_NOFILL|LBCTL_LOCK), 3
  csrci OD_CSR_LBCTL, LBCTL_LOCK
  csrr t0, OD_CSR_LBCTL
  check t0, LBCTL_NOFILL, 4
  lb_lock
  csrr t0, OD_CSR_LBCTL
  check t0, (LBCTL_NOFILL|LBCTL_LOCK), 5
  lb_unlock
  csrr t0, OD_CSR_LBCTL
  check t0, LBCTL_NOFILL, 6
  li t1, -1                       /* every bit: UNLOCK_ALL and unlisted bits read 0 */
  csrw OD_CSR_LBCTL, t1
  csrr t0, OD_CSR_LBCTL
  check t0, (LBCTL_NOFILL|LBCTL_LOCK), 7
  li t1, ~(LBCTL_NOFILL | LBCTL_LOCK)
  csrrw t0, OD_CSR_LBCTL, t1
  check t0, (LBCTL_NOFILL|LBCTL_LOCK), 8
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 9
  csrwi OD_CSR_LBCTL, LBCTL_UNLOCK_ALL
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 10

  /* L1: LOCKED counts the locked lines; UNLOCK_ALL by CSR; the lines stay valid */
  run l1, LBCTL_LOCK, 0
  check a4, (LOCKED_4|LBCTL_LOCK), 11
  csrr t0, OD_CSR_LBCTL
  check t0, LOCKED_4, 12
  csrwi OD_CSR_LBCTL, LBCTL_UNLOCK_ALL
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 13
  run l1, 0, 0
  check a4, 0, 14
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 15

  /* L2: the same with LB.UNLOCK */
  run l2, LBCTL_LOCK, 0
  check a4, (LOCKED_4|LBCTL_LOCK), 16
  csrr t0, OD_CSR_LBCTL
  check t0, LOCKED_4, 17
  lb_unlock
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 18
  run l2, 0, 0
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 19

  /* L3 locked, then NOFILL: L4 is not allocated, L3 still hits */
  run l3, LBCTL_LOCK, 0
  check a4, (LOCKED_4|LBCTL_LOCK), 20
  csrr t0, OD_CSR_LBCTL
  check t0, LOCKED_4, 21
  run l4, LBCTL_LOCK, LBCTL_NOFILL
  check a4, (LOCKED_4|LBCTL_NOFILL|LBCTL_LOCK), 22
  csrr t0, OD_CSR_LBCTL
  check t0, (LOCKED_4|LBCTL_NOFILL), 23
  run l4, 0, LBCTL_NOFILL
  csrr t0, OD_CSR_LBCTL
  check t0, (LOCKED_4|LBCTL_NOFILL), 24
  run l3, 0, LBCTL_NOFILL
  check a4, (LOCKED_4|LBCTL_NOFILL), 25
  csrr t0, OD_CSR_LBCTL
  check t0, (LOCKED_4|LBCTL_NOFILL), 26
  csrwi OD_CSR_LBCTL, LBCTL_UNLOCK_ALL
  csrr t0, OD_CSR_LBCTL
  check t0, 0, 27

  li t1, 8 * 8 * COUNT            /* eight passes of COUNT iterations */
  check_eq s2, t1, 28
  .option pop
  pass

  .option push
  .option rvc
  lb_pass l1
  lb_pass l2
  lb_pass l3
  lb_pass l4
  .option pop
