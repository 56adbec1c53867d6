ENTRY(_start)

/* Code, then the shared read-only data, then the program's own data with the
   stack at its top. Each part is its own segment, so the stream script finds
   the data regions from the program headers alone. */
PHDRS
{
  text PT_LOAD FLAGS(5);
  ro PT_LOAD FLAGS(4);
  rw PT_LOAD FLAGS(6);
}

SECTIONS
{
  . = 0x10000;
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } :text

  . = 0x40000;
  /* The leading doubleword keeps the segment from being empty, which the
     emulator's loader refuses. */
  .rodata : {
    QUAD(0)
    *(.rodata .rodata.* .srodata .srodata.*)
  } :ro

  . = 0x100000;
  .data : {
    *(.data .data.* .sdata .sdata.*)
  } :rw
  .bss : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } :rw

  /* The stack takes the top 4 KiB of the 64 KiB data region. */
  .stack 0x10f000 (NOLOAD) : {
    . += 0x1000;
    __stack = .;
  } :rw

  /DISCARD/ : {
    *(.eh_frame .eh_frame.* .comment .note .note.*)
    *(.tdata .tdata.* .tbss .tbss.*)
  }
}
