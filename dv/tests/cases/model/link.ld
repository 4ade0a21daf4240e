/* =============================================================================
 * link.ld : scalar test programs, code in ITCM and data in DTCM
 * ============================================================================= */

/* Code starts at 0x2000 because the ISA simulator keeps its boot ROM at
 * 0x1000, which the lower ITCM addresses would overlap. */

ENTRY(_start)

SECTIONS
{
  . = 0x2000;
  .text : { *(.text.init) *(.text*) }
  . = 0x10000;
  .data : { *(.data*) *(.sdata*) *(.rodata*) *(.srodata*) *(.bss*) *(.sbss*) }
}
