OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  . = ALIGN(4096);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(64);
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  . = ALIGN(64);
  .data : {
    *(.data .data.* .sdata .sdata.*)
  }

  . = ALIGN(4096);
  .bss (NOLOAD) : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  }

  . = ALIGN(4096);
  . += 0x10000;
  __stack_top = .;
}
