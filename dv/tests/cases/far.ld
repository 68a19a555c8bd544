/* Test program image with code in several 2 MiB regions */

OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  text PT_LOAD;
  data PT_LOAD;
  mid PT_LOAD;
  far1 PT_LOAD;
  far2 PT_LOAD;
}

SECTIONS
{
  . = 0x10000;

  /* Leave .text.mid and .text.far* to their own sections below. */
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

  /*
   * Each far section starts 4 KiB below an edge, so that its code runs across the edge.
   * 0x100000 flips bit 20 inside region 0, and 0x400000 and 0x800000 start regions 2 and 4.
   * The flat image spans every gap up to the last section, about 8 MiB.
   */
  .text.mid 0x0ff000 : {
    *(.text.mid)
  } :mid

  .text.far1 0x3ff000 : {
    *(.text.far1)
  } :far1

  .text.far2 0x7ff000 : {
    *(.text.far2)
  } :far2

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
