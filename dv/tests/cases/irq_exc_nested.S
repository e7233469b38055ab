/* Synchronous exceptions inside interrupt handlers (trap unit page, exceptions inside a
 * handler): the handler of source 2 (priority 3) and, preempting it, the handler of source
 * 6 (priority 9) each take an ECALL and a misaligned word load from a table in the ITCM
 * (misaligned loads outside the DTCMs trap with cause 4) that the exception handler emulates
 * byte by byte with LBU from mtval. Around the exceptions each handler checks that its mepc,
 * mcause and mstatus (MIE, MPIE, MPP) are unchanged; the common handler's exit record takes
 * the source from mcause, and the MRET of each handler must pop its frame and lower the level
 * (a level left raised hangs the program). Then an exception during an entry: the vector word of
 * source 5 is an ECALL, so the first handler instruction traps; the exception handler skips
 * it and the next word enters the common handler, which must still see mcause = source 5.
 * The exception handler counts ECALLs and misaligned loads; the counts are checked. */
#include "od_irq_test.h"

#define MSTATUS_TRAP_BITS 0x1888

  irq_log_data 32

  .section .bss
  .balign 4
exc_count:
  .space 8
  .text
  irq_vectors vtab, 16

/* read by the misaligned load of the handlers: in the ITCM, where it traps */
  .balign 8
mis_data:
  .word 0x44332211
  .word 0x88776655
  .word 0xccbbaa99

  .option push
  .option norvc
/* Table of the exception-during-entry phase: the vector of source 5 (cause 37) is an ECALL,
 * the word after it enters stub 5. */
  .balign 512
vtab2:
  .rept 37
  j irq_exception
  .endr
  ecall
  j irq_stubs + 16 * 5

/* ECALL (cause 11): skipped. Misaligned word load (cause 4) into a5: emulated from the
 * bytes at mtval. Anything else fails. Uses t0..t2, saved on the stack. */
irq_exception:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  li t1, 11
  beq t0, t1, exc_ecall
  li t1, 4
  beq t0, t1, exc_misaligned
  fail 90
exc_ecall:
  la t1, exc_count
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  j exc_skip
exc_misaligned:
  la t1, exc_count
  lw t2, 4(t1)
  addi t2, t2, 1
  sw t2, 4(t1)
  csrr t1, mtval
  lbu a5, 3(t1)
  slli a5, a5, 8
  lbu t2, 2(t1)
  or a5, a5, t2
  slli a5, a5, 8
  lbu t2, 1(t1)
  or a5, a5, t2
  slli a5, a5, 8
  lbu t2, 0(t1)
  or a5, a5, t2
exc_skip:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

/* Fails with code unless mepc, mcause and the trap bits of mstatus equal s1, s2, s3. */
.macro check_trap_state code
  csrr t1, mepc
  check_eq t1, s1, \code
  csrr t1, mcause
  check_eq t1, s2, \code + 1
  csrr t1, mstatus
  li t2, MSTATUS_TRAP_BITS
  and t1, t1, t2
  check_eq t1, s3, \code + 2
.endm

irq_action:
  addi sp, sp, -16
  sw ra, 0(sp)
  sw s1, 4(sp)
  sw s2, 8(sp)
  sw s3, 12(sp)
  csrr s1, mepc
  csrr s2, mcause
  csrr s3, mstatus
  li t2, MSTATUS_TRAP_BITS
  and s3, s3, t2
  li t1, 5
  beq a0, t1, act_done
  ecall
  check_trap_state 40
  la t1, mis_data
  lw a5, 5(t1)                /* misaligned in the ITCM: trapped and emulated */
  li t2, 0x99887766
  check_eq a5, t2, 43
  check_trap_state 44
  li t1, 2
  bne a0, t1, act_done
  /* source 6 preempts this handler; it takes its own exceptions at depth 2 */
  irq_set 6
  .rept 30
  nop
  .endr
  check_trap_state 47
  ecall
  check_trap_state 50
act_done:
  lw ra, 0(sp)
  lw s1, 4(sp)
  lw s2, 8(sp)
  lw s3, 12(sp)
  addi sp, sp, 16
  ret
  .option pop

TEST_BEGIN
  irq_edge 2, 3
  irq_edge 5, 4
  irq_edge 6, 9
  irq_log_reset
  irq_on vtab
  irq_set 2
  .rept 60
  nop
  .endr
  check_log 0, (LOG_ENTER | 2), 1
  check_log 1, (LOG_ENTER | 6), 2
  check_log 2, (LOG_EXIT | 6), 3
  check_log 3, (LOG_EXIT | 2), 4
  check_log_len 4, 5
  la t0, exc_count
  lw t1, 0(t0)
  check t1, 3, 6
  lw t1, 4(t0)
  check t1, 2, 7
  /* an ECALL in thread code afterwards is a plain exception */
  ecall
  la t0, exc_count
  lw t1, 0(t0)
  check t1, 4, 8

  /* exception during the entry of source 5 */
  irq_log_reset
  la t0, vtab2
  ori t0, t0, 1
  csrw mtvec, t0
  irq_set 5
  .rept 40
  nop
  .endr
  check_log 0, (LOG_ENTER | 5), 10
  check_log 1, (LOG_EXIT | 5), 11
  check_log_len 2, 12
  la t0, exc_count
  lw t1, 0(t0)
  check t1, 5, 13
  pass
