/* Start-up code of the Omaha-DSP test and application programs.
 *
 * Runs in machine mode from the reset pc (the first byte of .text.init in the ITCM):
 * zeroes the integer registers, sets the stack and global pointers, installs a default trap
 * handler, clears .bss, enables the FPU once (mstatus.FS = Initial) and calls main. The value
 * main returns is reported on two channels:
 *   - tohost (X DTCM, section .tohost) receives (code << 1) | 1: 1 is a pass, any other odd
 *     value a failure with that code; the testbench ends the simulation on this store;
 *   - the QEMU test device at 0x0010_0000 receives 0x5555 for a pass or
 *     (code << 16) | 0x3333 for a failure; on the core this store is never reached in a test
 *     because the testbench stops at the tohost store.
 * It then spins. A trap that no test handler catches reports code 0x800 + mcause.
 */
  .equ MSTATUS_FS_INITIAL, 0x00002000
  .equ QEMU_TEST_DEVICE, 0x00100000
  .equ QEMU_TEST_PASS, 0x5555
  .equ QEMU_TEST_FAIL, 0x3333
  .equ TRAP_CODE_BASE, 0x800

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  la t0, od_trap_default
  csrw mtvec, t0

  /* .bss is 8-byte aligned at both ends by the linker script. */
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sw zero, 0(t0)
  sw zero, 4(t0)
  addi t0, t0, 8
  j 1b
2:
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0

  call main

  .globl od_exit
od_exit:
  /* a0 = result code: 0 pass, anything else a failure */
  slli t0, a0, 1
  ori t0, t0, 1
  la t1, tohost
  sw t0, 0(t1)
  li t1, QEMU_TEST_DEVICE
  li t2, QEMU_TEST_PASS
  beqz a0, 3f
  slli t2, a0, 16
  li t3, QEMU_TEST_FAIL
  or t2, t2, t3
3:
  sw t2, 0(t1)
4:
  j 4b

  /* A trap no test expected: report it as a failure. mtvec needs 4-byte alignment. */
  .balign 4
  .globl od_trap_default
od_trap_default:
  csrr a0, mcause
  andi a0, a0, 0xff
  li t0, TRAP_CODE_BASE
  add a0, a0, t0
  j od_exit

  .section .tohost, "aw", @progbits
  .balign 8
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
