# =============================================================================
# cstart.s : stack set-up and tohost for the compiled C programs
# =============================================================================

  .section .text.init
  .globl _start
_start:
  li    sp, 0x12000
  call  main_c
1:
  j     1b

  .section .data
  .balign 8
  .globl tohost
tohost:
  .word 0, 0
  .globl fromhost
fromhost:
  .word 0, 0
