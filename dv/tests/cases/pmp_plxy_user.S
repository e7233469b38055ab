/* PMP on the Y address of a dual X/Y load (PMP page): in user mode, with PMP entry 0 a
 * NAPOT region over a Y DTCM buffer with no permission (machine-only data) and entry 1 the
 * whole address space with R, W and X, a PLXY whose Y pointer addresses the machine-only
 * buffer raises a load access fault with mtval the Y address and changes no register and no
 * pointer; the same PLXY with the Y pointer on an allowed Y word loads both words. In
 * machine mode the unlocked entry 0 does not apply and the load succeeds. */
#include "od_test.h"
#include "od_dsp_asm.h"

#define PMP_NAPOT  0x18
#define PMP_RWX    0x07

  .section .data
  .balign 8
xbuf:
  .word 0x1111, 0x2222
  .section .ydata, "aw"
  .balign 32
ysecret:
  .word 0x5ec2e7, 0, 0, 0, 0, 0, 0, 0
ypublic:
  .word 0x3333, 0

  .section .bss
  .balign 4
rec_cause:
  .word 0
rec_tval:
  .word 0

  .text
  .balign 4
handler:
  csrr s11, mcause
  li s10, 8
  beq s11, s10, 1f
  la s10, rec_cause
  sw s11, 0(s10)
  csrr s11, mtval
  sw s11, 4(s10)
  csrr s11, mepc
  addi s11, s11, 4
  csrw mepc, s11
  mret
1:
  /* ECALL from user mode: continue in machine mode at s9 */
  jr s9

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s2, xbuf
  la s3, ysecret
  la s4, ypublic
  srli t0, s3, 2
  ori t0, t0, 3              /* NAPOT, 32 bytes */
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, ((PMP_NAPOT | PMP_RWX) << 8) | PMP_NAPOT
  csrw pmpcfg0, t0
  la s9, m_return
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret

user_code:
  li a0, 111
  li a1, 222
  mv t1, s2
  mv t2, s3
  pset 0, 6
  pset 4, 7
  plxy 10, 11, 0, 0, 3       /* Y in the machine-only region: load access fault */
  la t3, rec_cause
  lw t4, 0(t3)
  check t4, 5, 1
  lw t4, 4(t3)
  check_eq t4, s3, 2
  check a0, 111, 3
  check a1, 222, 4
  pget 5, 4                  /* the Y pointer did not move */
  check_eq t0, s3, 5
  mv t2, s4
  pset 4, 7
  plxy 10, 11, 0, 0, 0       /* allowed Y word */
  check a0, 0x1111, 6
  check a1, 0x3333, 7
  ecall

m_return:
  mv t1, s2
  mv t2, s3
  pset 0, 6
  pset 4, 7
  plxy 10, 11, 0, 0, 0       /* machine mode: entry 0 is not locked */
  check a0, 0x1111, 8
  li t0, 0x5ec2e7
  check_eq a1, t0, 9
  .option pop
  pass
