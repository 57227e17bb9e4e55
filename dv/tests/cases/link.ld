OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text.init : { *(.text.init) } > ram
  .text : { *(.text .text.*) } > ram

  . = ALIGN(64);
  .tohost : { *(.tohost) } > ram

  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ram

  .data : {
    . = ALIGN(16);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.* .data .data.*)
  } > ram

  .bss (NOLOAD) : {
    . = ALIGN(16);
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(16);
    __bss_end = .;
  } > ram

  . = ALIGN(16);
  . = . + 0x4000;
  __stack_top = .;
  _end = .;
}
