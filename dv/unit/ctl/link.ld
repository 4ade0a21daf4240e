/* ============================================================================
 * link.ld : controller test program layout, bases set by --defsym
 * ========================================================================== */

OUTPUT_ARCH("riscv")
ENTRY(_start)

SECTIONS
{
  . = TEXT_BASE;
  .text : { *(.text.init) *(.text*) }

  . = DATA_BASE;
  .tohost : { *(.tohost) }
  .data : { *(.data*) *(.sdata*) *(.rodata*) *(.srodata*) *(.bss*) *(.sbss*) }
}
