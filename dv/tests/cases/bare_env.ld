/* Linker script of the programs that bring their own start-up code (sw=bare ld=bare_env.ld):
 * the layout of the common bare-metal test environments, which keep the HTIF words in
 * cacheable RAM: code from 0x8000_0000 (the entry point), tohost and fromhost in a section
 * .tohost on the next 4 KiB boundary, data and bss after it. No device page: every access
 * of the program, the host words included, goes through the data cache.
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .text : { *(.text .text.*) }
  .rodata : ALIGN(16) { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : ALIGN(64) { *(.data .data.* .sdata .sdata.*) }
  .bss : ALIGN(64) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    __bss_end = .;
  }
  . = ALIGN(16);
  . += 0x4000;
  _stack_top = .;
  _end = .;
  /DISCARD/ : { *(.note .note.* .comment .riscv.attributes) }
}
