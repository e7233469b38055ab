/* Imprecise store bus errors through the bus-error source (interrupt controller and trap unit
 * chapter, bus-error source; registers chapter, IC_BERR, IC_BERR_ADDR, IC_BERR_CTRL). Stores
 * outside the testbench AXI memory's window retire without a trap and are answered SLVERR;
 * each failed write pulses the controller's bus-error input, which sets IC_BERR.FLAG and, with
 * the flag clear, takes the address into IC_BERR_ADDR. Source 64 (cause 96, table word
 * 0x180) is enabled by IC_BERR_CTRL.IE with level 4. Case 1: two failing stores; the handler
 * is entered once, sees FLAG = 1, IC_BERR_ADDR = the first store's address,
 * IC_BERR_CTRL.ACTIVE = 1 and mcause 96, and clears the flag by writing 1 to IC_BERR. Case 2:
 * the handler leaves the flag set on its first entry, so the source is entered again after
 * the return, and clears it then. Case 3: with IC_BERR_CTRL.IE = 0 a failing store sets the
 * flag and the address but enters nothing; setting IE enters it. The handler records each
 * entry; the program checks the records. */
#include "od_irq_test.h"

#define ERR_A 0x90010000
#define ERR_B 0x90010008
#define ERR_C 0x90010010
#define ERR_D 0x90010020
#define WAIT_LOOPS 200

  .option norvc

  .section .bss
  .balign 4
rec_count:
  .space 4
rec:
  .space 16 * 8             /* per entry: mcause, IC_BERR, IC_BERR_ADDR, IC_BERR_CTRL */
keep_flag:
  .space 4                  /* entries that leave the flag set */

  .text
  .balign 512
  OD_IRQ_VECTORS_HEAD vtab, bad
  .rept 64
  j bad                     /* sources 0..63 */
  .endr
  j h_berr                  /* source 64: cause 96, mtvec.BASE + 0x180 */
bad:
  fail 99

h_berr:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  la t0, rec_count
  lw t1, 0(t0)
  slli t2, t1, 4
  la t3, rec
  add t2, t2, t3
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t3, mcause
  sw t3, 0(t2)
  li t0, OD_IRQ_BASE
  lw t3, OD_IRQ_BERR(t0)
  sw t3, 4(t2)
  lw t3, OD_IRQ_BERR_ADDR(t0)
  sw t3, 8(t2)
  lw t3, OD_IRQ_BERR_CTRL(t0)
  sw t3, 12(t2)
  la t1, keep_flag
  lw t2, 0(t1)
  beqz t2, 1f
  addi t2, t2, -1
  sw t2, 0(t1)
  j 2f
1:
  li t3, 1
  sw t3, OD_IRQ_BERR(t0)    /* the source is active until the MRET: no re-entry before it */
2:
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 16
  mret

/* Waits until rec_count reaches n (at most WAIT_LOOPS iterations), fails with code. */
.macro wait_count n, code
  li s3, WAIT_LOOPS
.Lwait\@:
  la t0, rec_count
  lw t1, 0(t0)
  li t2, \n
  beq t1, t2, .Ldone\@
  addi s3, s3, -1
  bnez s3, .Lwait\@
  fail \code
.Ldone\@:
.endm

/* Record k: mcause 96, the IC_BERR flag, the address, IC_BERR_CTRL (IE and ACTIVE). */
.macro check_rec k, addr, code
  la s4, rec + 16 * (\k)
  lw t1, 0(s4)
  check t1, OD_IRQ_MCAUSE(OD_IRQ_SRC_BUS_ERROR), \code
  lw t1, 4(s4)
  check t1, 1, \code + 1
  lw t1, 8(s4)
  check t1, \addr, \code + 2
  lw t1, 12(s4)
  check t1, 3, \code + 3
.endm

TEST_BEGIN
  irq_wr OD_IRQ_SRC_CFG(OD_IRQ_SRC_BUS_ERROR), 4
  irq_wr OD_IRQ_BERR_CTRL, 1
  irq_on vtab
  /* case 1: two failing stores, one entry with the first address */
  li s1, ERR_A
  li s2, ERR_B
  li t0, 0x11111111
  sw t0, 0(s1)
  sw t0, 0(s2)
  wait_count 1, 10
  .rept 40
  nop
  .endr
  la t0, rec_count
  lw t1, 0(t0)
  check t1, 1, 11
  check_rec 0, ERR_A, 12
  irq_rd t1, OD_IRQ_BERR
  check t1, 0, 16
  irq_rd t1, OD_IRQ_BERR_CTRL
  check t1, 1, 17           /* IE, no longer active */

  /* case 2: the first entry leaves the flag set; the source is entered again */
  la t0, keep_flag
  li t1, 1
  sw t1, 0(t0)
  li s1, ERR_C
  sw t0, 0(s1)
  wait_count 3, 20
  check_rec 1, ERR_C, 21
  check_rec 2, ERR_C, 25
  irq_rd t1, OD_IRQ_BERR
  check t1, 0, 29

  /* case 3: with IE = 0 the flag and address are taken but nothing enters */
  irq_wr OD_IRQ_BERR_CTRL, 0
  li s1, ERR_D
  sw t0, 0(s1)
  .rept 60
  nop
  .endr
  irq_rd t1, OD_IRQ_BERR
  check t1, 1, 30
  irq_rd t1, OD_IRQ_BERR_ADDR
  li t2, ERR_D
  check_eq t1, t2, 31
  la t0, rec_count
  lw t1, 0(t0)
  check t1, 3, 32
  irq_wr OD_IRQ_BERR_CTRL, 1
  wait_count 4, 33
  check_rec 3, ERR_D, 34
  pass
