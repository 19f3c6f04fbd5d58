/* Checker core's split-mode programs, in a RAM region of their own above the main programs */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80040000, LENGTH = 60K
  flags (rw) : ORIGIN = 0x8004F000, LENGTH = 4K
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
  . = . + 4K;
  _stack_top = .;

  /* The testbench watches these lines at fixed addresses */
  .flags (NOLOAD) : {
    *(.flags)
  } > flags
}
