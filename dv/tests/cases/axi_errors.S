/* Error responses on the AXI master port. The testbench's AXI memory answers SLVERR outside its
 * window: a load there is a precise load access fault (cause 5, mtval the address, the
 * destination unchanged, younger instructions not executed); a store there retires without a
 * trap and raises the imprecise bus error (bus_error_o, checked by the testbench against the
 * reference model); a fetch there is an instruction access fault (cause 1, mepc and mtval the
 * address); a load squashed with its read outstanding runs again and gets its own data. The
 * handler records mcause, mepc and mtval; for a fetch fault it returns to the address in s11. */
#include "od_test.h"

#define AXI_ERR_ADDR 0x90010000

  .section .axidata, "aw"
  .balign 8
axi_ok:
  .word 0x600df00d

  .section .bss
  .balign 4
rec:
  .space 16

  .text
  .balign 4
handler:
  la t1, rec
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mtval
  sw t0, 4(t1)
  csrr t0, mepc
  sw t0, 8(t1)
  lw t2, 12(t1)
  addi t2, t2, 1
  sw t2, 12(t1)
  csrr t2, mcause
  li t3, 1
  beq t2, t3, 1f
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  csrw mepc, s11
  mret

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s0, rec
  li s1, AXI_ERR_ADDR
  li a1, 0x5a5a5a5a
  li a2, 0
  /* load error: precise, the next instruction (addi a2) runs once after the return */
  lw a1, 8(s1)
  addi a2, a2, 1
  check a1, 0x5a5a5a5a, 1
  check a2, 1, 2
  lw t0, 0(s0)
  check t0, 5, 3
  lw t0, 4(s0)
  addi t1, s1, 8
  check_eq t0, t1, 4
  /* a good AXI load after the failed one */
  la t2, axi_ok
  lw a3, 0(t2)
  check a3, 0x600df00d, 5
  /* store error: no trap */
  li t0, 0x77
  sw t0, 12(s1)
  fence
  lw t0, 12(s0)
  check t0, 1, 6
  /* fetch error */
  la s11, back
  jr s1
back:
  lw t0, 0(s0)
  check t0, 1, 7
  lw t0, 4(s0)
  check_eq t0, s1, 8
  lw t0, 8(s0)
  check_eq t0, s1, 9
  lw t0, 12(s0)
  check t0, 2, 10
  /* the AXI memory still answers */
  la t2, axi_ok
  lw a3, 0(t2)
  check a3, 0x600df00d, 11
  /* an AXI load right behind an ECALL is squashed while its read is outstanding (the ECALL
   * traps at W); its response is dropped and the load runs again after the handler */
  la s2, axi_ok
  li a4, 0
  ecall
  lw a4, 0(s2)
  check a4, 0x600df00d, 12
  lw t0, 0(s0)
  check t0, 11, 13
  lw t0, 12(s0)
  check t0, 3, 14
  .option pop
  pass
