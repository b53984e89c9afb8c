/* Harness image in the first megabyte of DRAM on the virt machine */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  dram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : { *(.text.start) *(.text .text.*) } > dram
  .rodata : { *(.rodata .rodata.*) *(.srodata .srodata.*) } > dram
  .data : { *(.data .data.*) *(.sdata .sdata.*) } > dram
  .bss (NOLOAD) : { *(.bss .bss.*) *(.sbss .sbss.*) *(COMMON) } > dram
  . = ALIGN(16);
  . += 0x4000;
  stack_top = .;
}
