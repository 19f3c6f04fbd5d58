/* Bare-metal RV64 test programs, RAM at 0x8000_0000 */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 256K
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(8) {
    PROVIDE(__global_pointer$ = . + 0x800);
    *(.data .data.* .sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(8) {
    *(.bss .bss.* .sbss .sbss.* COMMON)
  } > ram

  .tohost : ALIGN(64) {
    *(.tohost)
  } > ram

  . = ALIGN(16);
  _stack_bottom = .;
  . = . + 8K;
  _stack_top = .;
  _end = .;
}
