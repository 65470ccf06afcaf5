/* Test program layout; jc_boot_address comes from the link command */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = jc_boot_address;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  . = ALIGN(64);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  . = ALIGN(64);
  .data : { *(.data .data.*) }
  .sdata : {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }
  . = ALIGN(64);
  .bss (NOLOAD) : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  }
  . = ALIGN(64);
  .stack (NOLOAD) : { *(.stack) }
  _end = .;
  /DISCARD/ : { *(.comment) *(.note*) *(.eh_frame*) }
}
