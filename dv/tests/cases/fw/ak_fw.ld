/* =============================================================================
 * ak_fw.ld : firmware layout, code in ITCM and data in DTCM
 * ============================================================================= */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  itcm (rx)  : ORIGIN = 0x00000, LENGTH = 16K
  dtcm (rw)  : ORIGIN = 0x10000, LENGTH = 0x1F00
  mbox (rw)  : ORIGIN = 0x11F00, LENGTH = 0x100
}

SECTIONS
{
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } > itcm

  /* Read-only data sits in DTCM because the controller cannot load from ITCM */
  .data : {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(4);
  } > dtcm

  .bss (NOLOAD) : {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > dtcm

  __stack_top = ORIGIN(mbox);

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
