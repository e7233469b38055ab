/* Linker script of the npu-control configuration: its memory regions and stack size; the output
 * sections are those of sw/link/od_sections.ld (link with -L sw/link).
 *
 * The stack is the top __stack_size bytes of the X DTCM. A program that needs another size
 * links with -Wl,--defsym=__stack_size=BYTES (a multiple of 16).
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ITCM   (rx)  : ORIGIN = 0x80000000, LENGTH = 64K
  XDTCM  (rw)  : ORIGIN = 0x80100000, LENGTH = 64K
  YDTCM  (rw)  : ORIGIN = 0x80200000, LENGTH = 64K
  AXIMEM (rwx) : ORIGIN = 0x90000000, LENGTH = 64K
}

PROVIDE(__stack_size = 4K);

INCLUDE od_sections.ld
