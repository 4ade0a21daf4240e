# =============================================================================
# csr.S : context number CSR reads, fences
# =============================================================================

#include "common.inc"

# CSR and fence.i forms are written with .insn, so the program builds with
# -march=rv32imc alone. The CSR number 0xf14 is -236 as a signed immediate.

  .section .text.init
  .globl _start
_start:
  .insn i 0x73, 2, a0, x0, -236        # csrrs a0, mhartid, x0
  .insn i 0x73, 3, a1, x0, -236        # csrrc a1, mhartid, x0
  .insn i 0x73, 6, a2, x0, -236        # csrrsi a2, mhartid, 0
  .insn i 0x73, 7, a3, x0, -236        # csrrci a3, mhartid, 0
  fence
  .insn i 0x0f, 1, x0, x0, 0            # fence.i
  add   a4, a0, a1
  or    a4, a4, a2
  STOP
  TOHOST
