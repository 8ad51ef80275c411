OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 8M
}

SECTIONS
{
  .text.init : { *(.text.init) } > RAM
  .text : { *(.text .text.*) } > RAM
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) } > RAM
  . = ALIGN(0x1000);
  .rodata : { *(.rodata .rodata.*) } > RAM
  .data : { *(.data .data.*) *(.sdata .sdata.*) } > RAM
  .bss (NOLOAD) : { *(.bss .bss.*) *(.sbss .sbss.*) } > RAM
  . = ALIGN(0x1000);
  _page_tables = .;
  .testdata 0x80200000 : { *(.testdata .testdata.*) } > RAM
  _end = .;
}
