/* Shadow stack: handlers that clobber the accumulators, the static and dynamic flags and
 * DSPSTAT without saving them; the interrupted code finds its own values again. Source 1
 * (priority 4) clobbers everything, sets source 2 (priority 9), which preempts it and
 * clobbers everything again; source 1 then checks that its own values survived. The thread
 * checks its values after the return. Then the interrupt point is swept (k = 0..23 cycles
 * after the IPSET store) over a stream in which a MAC (flags in E2) feeds a MAC predicated on
 * the same accumulator's N at distance 2 and an FGET of that N, and a MAC sequence
 * accumulates: the model checks every instruction, so a predicate evaluated on the handler's
 * flags or a lost MAC shows. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

#define X_S2 18
#define X_S3 19
#define X_S4 20
#define X_S5 21
#define X_A3 13
#define X_A4 14
#define X_A5 15

  irq_log_data 64

  .text
  irq_vectors vtab, 4

irq_exception:
  fail 99

/* clobbers a0..a3 and the flags, sets DSPSTAT */
.macro clobber base
  li a3, \base
  acc_wlo 0, X_A3
  acc_wlo 1, X_A3
  acc_clr 2
  acc_wlo 3, X_A3
  mac2_h 3, X_A3, X_A3
  li a4, \base + 0x111
  csrw OD_CSR_DSPFLAGS, a4
  li a4, 1
  csrw OD_CSR_DSPSTAT, a4
.endm

irq_action:
  li t1, 1
  beq a0, t1, act1
  li t1, 2
  beq a0, t1, act2
  ret
act1:
  clobber 0x0333
  li a4, 0x0055
  acc_wlo 1, X_A4
  li a4, 0x0333 + 0x111
  csrw OD_CSR_DSPFLAGS, a4
  irq_set 2
  .rept 20
  nop
  .endr
  /* source 2 ran here: its values are gone */
  csrr a5, OD_CSR_DSPFLAGS
  li a4, 0x0333 + 0x111
  check_eq a4, a5, 41
  acc_ext X_A5, 1, 0
  check a5, 0x0055, 40
  ret
act2:
  clobber 0x0666
  li a4, 0
  csrw OD_CSR_DSPSTAT, a4
  ret

TEST_BEGIN
  irq_edge 1, 4
  irq_edge 2, 9
  irq_log_reset
  /* thread state: a0 = 0x7f_1234_5678, a1 = -5, a2 = 23 from a MAC, a3 = 0 */
  li s2, 0x12345678
  acc_wlo 0, X_S2
  li s3, 0x7f
  acc_whi 0, X_S3
  li s2, -5
  acc_wlo 1, X_S2
  li s2, 0x00030002
  li s3, 0x00050004
  acc_clr 2
  mac2_h 2, X_S2, X_S3
  acc_clr 3
  li s4, 0x2a5
  csrw OD_CSR_DSPFLAGS, s4
  csrwi OD_CSR_DSPSTAT, 0
  irq_on vtab
  irq_set 1
  .rept 60
  nop
  .endr
  check_log 0, (LOG_ENTER | 1), 1
  check_log 1, (LOG_ENTER | 2), 2
  check_log 2, (LOG_EXIT | 2), 3
  check_log 3, (LOG_EXIT | 1), 4
  /* the flags first: ACC.EXT and ACC.SRA write Z, N, V */
  csrr s5, OD_CSR_DSPFLAGS
  check s5, 0x2a5, 10
  csrr s5, OD_CSR_DSPSTAT
  check s5, 0, 11
  acc_ext X_S5, 0, 0
  li s4, 0x12345678
  check_eq s5, s4, 5
  acc_sra 0, 16
  acc_ext X_S5, 0, 16
  check s5, 0x7f, 6
  acc_ext X_S5, 1, 0
  check s5, -5, 7
  acc_ext X_S5, 2, 0
  check s5, 23, 8
  acc_ext X_S5, 3, 0
  check s5, 0, 9

  /* Sweep: IPSET, k nops, then the MAC and predicate stream. */
  li s6, 0
  li s7, 24
sweep:
  irq_log_reset
  acc_clr 0
  acc_clr 1
  li s2, 0x00010001
  li s3, 0x7fff8000
  irq_set 1
  mv s8, s6
delay:
  beqz s8, stream
  addi s8, s8, -1
  j delay
stream:
  .rept 4
  mac2_h 0, X_S2, X_S3
  nop
  mac2_h 0, X_S2, X_S2, 10   /* under N(a0) */
  fget 1, 1, 0, 1            /* f1 = N(a0) */
  acc_wlo 1, X_S2, 2         /* under f1 */
  .endr
  .rept 30
  nop
  .endr
  check_log 3, (LOG_EXIT | 1), 20
  addi s6, s6, 1
  bltu s6, s7, sweep
  pass
