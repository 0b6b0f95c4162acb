/* Cross-check program layout on the virt machine */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }

  /* The case file maps this page for the S- and U-mode access stubs */
  . = ALIGN(4096);
  .stub : { stub_page = .; *(.stub) }

  . = ALIGN(4096);
  .text : { *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }

  . = ALIGN(16);
  . = . + 0x2000;
  stack_top = .;

  ASSERT(stub_page == 0x80001000, "the stub page must sit at 0x80001000")
  ASSERT(stack_top <= 0x80010000, "the program overlaps the page tables")
}
