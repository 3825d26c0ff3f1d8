OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .data : { *(.data .data.* .rodata .rodata.*) }
  .bss : { *(.bss .bss.* COMMON) }
  . = 0x80200000;
  .testdata : { *(.testdata) }
  . = 0x80400000;
  .bigdata : { *(.bigdata) }
  _end = .;
}
