/* Linker script of the test programs.
 *
 * Code and data in cacheable RAM from 0x8000_0000 (reset PC and boot_addr_i).
 * The HTIF words tohost and fromhost sit in their own 4 KiB page in device space
 * (0x4000_0000, uncached and strongly ordered), so that the testbench and Spike can
 * update fromhost without a cache in the way. Spike must map that page:
 * spike -m0x40000000:0x1000,0x80000000:0x80000000.
 * The stack (64 KiB) follows the data, so that a small program stays L1-resident.
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  HTIF (rw)  : ORIGIN = 0x40000000, LENGTH = 4K
  RAM  (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > RAM

  .rodata : ALIGN(16) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > RAM

  .data : ALIGN(64) {
    *(.data .data.*)
    . = ALIGN(8);
    PROVIDE(__global_pointer$ = . + 0x800);
    *(.sdata .sdata.*)
  } > RAM

  .bss (NOLOAD) : ALIGN(64) {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(64);
    __bss_end = .;
  } > RAM

  .stack (NOLOAD) : ALIGN(64) {
    . += 0x10000;
    _stack_top = .;
  } > RAM

  .tohost : {
    *(.tohost)
  } > HTIF

  /DISCARD/ : {
    *(.note .note.* .comment .riscv.attributes)
  }
}
