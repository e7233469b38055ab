/* Linker script of the sensor-hub configuration.
 *
 * Memory map of the specification's programmer's model: code in the ITCM; constants, data,
 * .bss, the stack and the host-communication words in the X DTCM; the section .ydata in the
 * Y DTCM; the section .axidata in the memory behind the AXI master port (at 0x9000_0000 in
 * the testbench). Data accesses to the ITCM are not supported, so .rodata goes to the X DTCM too.
 * The stack starts at the top of the X DTCM and grows down.
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ITCM  (rx)  : ORIGIN = 0x80000000, LENGTH = 8K
  XDTCM (rw)  : ORIGIN = 0x80100000, LENGTH = 4K
  YDTCM (rw)  : ORIGIN = 0x80200000, LENGTH = 4K
  AXIMEM (rwx) : ORIGIN = 0x90000000, LENGTH = 64K
}

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ITCM

  .tohost : ALIGN(8) {
    KEEP(*(.tohost))
  } > XDTCM

  .rodata : ALIGN(8) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > XDTCM

  .data : ALIGN(8) {
    *(.data .data.*)
  } > XDTCM

  .sdata : ALIGN(8) {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > XDTCM

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > XDTCM

  .ydata : ALIGN(8) {
    *(.ydata .ydata.*)
  } > YDTCM

  /* Code and data behind the AXI master port (the testbench's AXI memory). */
  .axidata : ALIGN(8) {
    *(.axidata .axidata.*)
  } > AXIMEM

  __stack_top = ORIGIN(XDTCM) + LENGTH(XDTCM);

  /DISCARD/ : {
    *(.eh_frame .eh_frame_hdr)
    *(.comment)
  }
}
