/* Output sections of the Omaha-DSP programs, included by the configuration's linker script
 * (sw/link/CONFIG.ld), which defines the memory regions ITCM, XDTCM, YDTCM and AXIMEM and the
 * stack size __stack_size. Link with -L sw/link so that the INCLUDE finds this file.
 *
 * Memory map of the programmer's model: code in the ITCM; the section .itcmconst (constants
 * that software chooses to keep in the ITCM, read by loads that the core performs at W: see
 * the timing chapter) after it; the host-communication words, constants (.rodata), data,
 * .bss and the stack in the X DTCM; the section .ydata in the Y DTCM; the section .axidata
 * in the memory behind the AXI master port (at 0x9000_0000 in the testbench). The stack takes
 * the top __stack_size bytes of the X DTCM and grows down from its end; the link fails when
 * .data, .bss and the stack do not fit together.
 */
SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ITCM

  .itcmconst : ALIGN(8) {
    *(.itcmconst .itcmconst.*)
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
  __stack_bottom = __stack_top - __stack_size;

  /DISCARD/ : {
    *(.eh_frame .eh_frame_hdr)
    *(.comment)
  }
}

ASSERT(__stack_size >= 256 && __stack_size % 16 == 0,
       "__stack_size must be a multiple of 16 bytes, at least 256")
ASSERT(__bss_end <= __stack_bottom,
       "X DTCM: .tohost, .rodata, .data, .sdata and .bss overlap the stack (__stack_size)")
ASSERT(__stack_top % 16 == 0, "the stack top must be 16-byte aligned (RISC-V psABI)")
