/* Synchronous traps in machine mode: ECALL (cause 11, mtval 0), EBREAK (cause 3), an
 * illegal instruction (cause 2, mtval = the instruction bits), an unknown CSR and a write to
 * a read-only CSR (illegal). The handler records mcause, mepc and mtval and returns past the
 * trapping instruction; the test checks each record. mtvec direct mode. */
#include "od_test.h"

  .section .bss
  .balign 4
rec_cause:
  .word 0
rec_epc:
  .word 0
rec_tval:
  .word 0
rec_count:
  .word 0

  .text
  .balign 4
handler:
  csrr t0, mcause
  la t1, rec_cause
  sw t0, 0(t1)
  csrr t0, mepc
  sw t0, 4(t1)
  /* mtval of a breakpoint is not checked: the specification gives 0, other
   * implementations (the QEMU comparison) give the pc */
  csrr t0, mcause
  addi t0, t0, -3
  beqz t0, 1f
  csrr t0, mtval
  sw t0, 8(t1)
1:
  lw t0, 12(t1)
  addi t0, t0, 1
  sw t0, 12(t1)
  csrr t0, mepc
  addi t0, t0, 4             /* every trapping instruction here is 32 bits */
  csrw mepc, t0
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, rec_cause
t_ecall:
  ecall
  lw a1, 0(s0)
  check a1, 11, 1
  lw a1, 4(s0)
  la a2, t_ecall
  check_eq a1, a2, 2
  lw a1, 8(s0)
  check a1, 0, 3
t_ebreak:
  ebreak
  lw a1, 0(s0)
  check a1, 3, 4
  lw a1, 4(s0)
  la a2, t_ebreak
  check_eq a1, a2, 5
t_illegal:
  .word 0x0000000f | (7 << 12) /* MISC-MEM with funct3 7: reserved */
  lw a1, 0(s0)
  check a1, 2, 6
  lw a1, 4(s0)
  la a2, t_illegal
  check_eq a1, a2, 7
  lw a1, 8(s0)
  check a1, 0x0000700f, 8
t_zero:
  .word 0x00000000           /* the all-zero encoding is illegal */
  lw a1, 0(s0)
  check a1, 2, 9
  lw a1, 8(s0)
  check a1, 0, 10
t_csr_unknown:
  csrr a3, 0x8ff             /* no such CSR */
  lw a1, 0(s0)
  check a1, 2, 11
  lw a1, 4(s0)
  la a2, t_csr_unknown
  check_eq a1, a2, 12
t_csr_ro:
  csrw mhartid, zero         /* read-only CSR */
  lw a1, 0(s0)
  check a1, 2, 13
  lw a1, 4(s0)
  la a2, t_csr_ro
  check_eq a1, a2, 14
  lw a1, 12(s0)
  check a1, 6, 15
  .option pop
  pass
