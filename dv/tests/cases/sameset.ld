/* Test program image with two functions 8 MiB up */

OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  text PT_LOAD;
  data PT_LOAD;
  first PT_LOAD;
  second PT_LOAD;
}

SECTIONS
{
  . = 0x10000;

  /* Leave .text.first and .text.second to their own sections below. */
  .text : {
    KEEP(*(.text.start))
    *(.text)
  } :text

  .rodata : {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } :text

  /* Start the data segment on a fresh page so that its file offset matches its address. */
  . = ALIGN(0x1000);

  .data : {
    *(.data .data.*)
  } :data

  .sdata : {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } :data

  .bss (NOLOAD) : {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(16);
    __bss_end = .;
  } :data

  .stack (NOLOAD) : {
    . = ALIGN(16);
    . += 0x10000;
    __stack_top = .;
  } :data

  /* Two functions of one 512 KiB region whose entry blocks share BTB set 282 */
  .text.first 0x83abe0 : {
    *(.text.first)
  } :first

  .text.second 0x87e5c6 : {
    *(.text.second)
  } :second

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
