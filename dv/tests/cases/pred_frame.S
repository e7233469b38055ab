/* The per-register flags across an interrupt (DSP-extension chapter, section "Branch file",
 * CSR access and saving): the shadow-stack frame saves the static flags, the accumulator
 * flags and DSPSTAT.SV (DSPFLAGS layout) and V of x1..x31 (DSPXV layout), and MRET restores
 * them. The thread sets a DSPXV pattern (V of a3, a5, s3, t3), accumulator flags, static
 * flags and SV; the handler, entered on edge source 1, overwrites all of them (CSR writes, a
 * saturating ADDS.W into s3, a MAC) and its exit code restores a3 and a5 with loads, which
 * write V = 0. After the return every saved flag is the thread's again: V(a3) and V(a5) come
 * back from the frame despite the loads, V(s3) is the thread's 0 although s3 keeps the
 * handler's value, and a predicate on V(a3) executes. The handler checks that it ran. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

#define CSR_DSPXV 0x802
#define PV 11
#define X_A1 11
#define X_A3 13
#define X_S3 19
#define X_S4 20
/* the thread's flags: V of a3, a5, t3 (not s3); f = 0xa5, Z(a0), N(a1), V(a3) */
#define THREAD_XV ((1 << 13) | (1 << 15) | (1 << 28))
#define THREAD_FLAGS (0xa5 | (1 << 8) | (1 << 12) | (1 << 19))
#define HANDLER_FLAGS (0x5a | (1 << 9) | (1 << 13) | (1 << 17))

  irq_log_data 8

  .text
  irq_vectors vtab, 2

irq_exception:
  fail 99

irq_action:
  li t1, 1
  bne a0, t1, 1f
  li t1, -1
  csrw CSR_DSPXV, t1
  li t1, HANDLER_FLAGS
  csrw OD_CSR_DSPFLAGS, t1
  csrw OD_CSR_DSPSTAT, zero
  li s3, 0x7fffffff
  od_simd 4, 0, X_S3, X_S3, X_S3       /* ADDS.W s3 saturates: V(s3) = 1 */
  li s4, 0x00010001
  mac2_h 0, X_S4, X_S4
  li a3, 0
  li a5, 0
  la t1, handler_ran
  li t2, 1
  sw t2, 0(t1)
1:
  ret

  .section .bss
  .balign 4
handler_ran:
  .space 4

  .text
TEST_BEGIN
  .option push
  .option norvc
  irq_edge 1, 4
  irq_log_reset
  li a3, 0x7fffffff
  li a5, 0x1234
  li s3, 0
  li t3, -1
  li a1, 1
  acc_clr 0
  li t1, THREAD_FLAGS
  csrw OD_CSR_DSPFLAGS, t1
  li t1, THREAD_XV
  csrw CSR_DSPXV, t1
  li t1, 1
  csrw OD_CSR_DSPSTAT, t1
  irq_on vtab
  irq_set 1
  .rept 60
  nop
  .endr
  csrr s5, CSR_DSPXV
  csrr s6, OD_CSR_DSPFLAGS
  csrr s7, OD_CSR_DSPSTAT
  check_log 0, (LOG_ENTER | 1), 1
  check_log 1, (LOG_EXIT | 1), 2
  la t1, handler_ran
  lw t1, 0(t1)
  check t1, 1, 3
  /* t5 and t6 were written by irq_set after the DSPXV write: V = 0 */
  li t1, THREAD_XV
  check_eq s5, t1, 4
  li t1, THREAD_FLAGS
  check_eq s6, t1, 5
  check s7, 1, 6
  /* s3 keeps the handler's value with the thread's V = 0 */
  li t1, 0x7fffffff
  check_eq s3, t1, 7
  check a3, 0x7fffffff, 8
  check a5, 0x1234, 9
  /* V(a3) = 1 from the frame: the predicated ADD.H executes */
  od_simd 0, 0, X_A3, X_A1, X_A1, PV
  check a3, 2, 10
  .option pop
  pass
