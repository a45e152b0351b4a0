OUTPUT_ARCH("riscv")
ENTRY(_start)

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

SECTIONS
{
  . = 0x80000000;

  .text : {
    *(.text.init)
    *(.text .text.*)
  } :text

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } :text

  .tohost : ALIGN(4096) {
    *(.tohost)
  } :data

  .data : ALIGN(64) {
    *(.data .data.* .sdata .sdata.*)
  } :data

  .bss : ALIGN(8) {
    *(.sbss .sbss.* .bss .bss.*)
    *(COMMON)
  } :data

  .stack (NOLOAD) : ALIGN(16) {
    . += 16K;
    _stack_top = .;
  } :data

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
  }
}
