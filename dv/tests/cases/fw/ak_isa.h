/* =============================================================================
 * ak_isa.h : Angklung-BBP custom instructions for assembly and C
 * ============================================================================= */

#ifndef AK_ISA_H
#define AK_ISA_H

/* ============================================================================
 * Encodings
 * ============================================================================ */

#define AK_OPC_TASK   0x0B
#define AK_OPC_DESC   0x2B
#define AK_OPC_LOOP   0x5B
#define AK_OPC_ISSUE  0x7B

#define AK_UNIT_CMAC0 0
#define AK_UNIT_CMAC1 1
#define AK_UNIT_CALU  2
#define AK_UNIT_VIT   3
#define AK_UNIT_BIT   4
#define AK_UNIT_DMA   5

#define AK_EV_DETECT0 (1u << 0)
#define AK_EV_DETECT1 (1u << 1)
#define AK_EV_WMARK0  (1u << 2)
#define AK_EV_WMARK1  (1u << 3)
#define AK_EV_JOB     (1u << 4)
#define AK_EV_DMA     (1u << 5)
#define AK_EV_BANK    (1u << 6)
#define AK_EV_SW      (1u << 7)

/* Descriptor words */
#define AK_DESC_W0(base, step, count) \
  ((((count) & 0x7FFu) << 21) | (((step) & 0x7FFu) << 10) | ((base) & 0x3FFu))
#define AK_DESC_W1(lo, hi, bank, mode, dir) \
  ((((dir) & 1u) << 27) | (((mode) & 7u) << 24) | (((bank) & 0xFu) << 20) | \
   (((hi) & 0x3FFu) << 10) | ((lo) & 0x3FFu))

#define AK_AM_LINEAR   0
#define AK_AM_STRIDED  1
#define AK_AM_CIRC     2
#define AK_AM_INDIRECT 3
#define AK_AM_BITREV   4
#define AK_AM_DIGITREV 5
#define AK_AM_FFT      6

#define AK_DIR_READ    0
#define AK_DIR_WRITE   1

/* FFT-stage step field: stages S, digit position p, digit reverse r */
#define AK_FFT_STEP(s, p, r) ((((r) & 1u) << 6) | (((p) & 7u) << 3) | ((s) & 7u))

/* Result status word */
#define AK_RES_VALID        (1u << 31)
#define AK_RES_STATUS(word) (((word) >> 4) & 3u)

#ifdef __ASSEMBLER__

/* ============================================================================
 * Assembler macros
 * ============================================================================ */

.macro ak_yield
  .insn r AK_OPC_TASK, 0, 0, x0, x0, x0
.endm

.macro ak_wait rd, rs1
  .insn r AK_OPC_TASK, 0, 1, \rd, \rs1, x0
.endm

.macro ak_vwait rs1
  .insn r AK_OPC_TASK, 0, 2, x0, \rs1, x0
.endm

.macro ak_post rs1
  .insn r AK_OPC_TASK, 0, 3, x0, \rs1, x0
.endm

.macro ak_done
  .insn r AK_OPC_TASK, 0, 4, x0, x0, x0
.endm

.macro ak_rearm rs1
  .insn r AK_OPC_TASK, 0, 5, x0, \rs1, x0
.endm

.macro ak_abort rs1
  .insn r AK_OPC_TASK, 0, 6, x0, \rs1, x0
.endm

.macro ak_claim rs1
  .insn r AK_OPC_TASK, 1, 0, x0, \rs1, x0
.endm

.macro ak_give rs1, rs2
  .insn r AK_OPC_TASK, 1, 1, x0, \rs1, \rs2
.endm

.macro ak_release rs1
  .insn r AK_OPC_TASK, 1, 2, x0, \rs1, x0
.endm

/* funct7 = {clear, word[1:0], slot[1:0]} */
.macro ak_vres rd, slot, word, clear
  .insn r AK_OPC_TASK, 2, (((\clear) << 4) | ((\word) << 2) | (\slot)), \rd, x0, x0
.endm

.macro ak_setdesc n, rs1, rs2
  .insn r AK_OPC_DESC, 0, \n, x0, \rs1, \rs2
.endm

.macro ak_setparam n, rs1
  .insn r AK_OPC_DESC, 1, \n, x0, \rs1, x0
.endm

/* The offset is the number of bytes from the loop instruction to the last
 * body instruction. The assembler cannot take it from a label ahead of the
 * loop, so bodies are written with .option norvc and ak_loop_check confirms
 * the offset once the last label is known. */
.macro ak_loop level, rs1, offset
  .insn i AK_OPC_LOOP, \level, x0, \rs1, \offset
.endm

.macro ak_loop_check start, last, offset
  .if (\last - \start) != (\offset)
  .error "hardware loop offset does not match its body"
  .endif
.endm

/* CSR read (csrrs rd, csr, x0), kept as .insn so -march needs no Zicsr.
 * CSR numbers from 0x800 up are written as negative 12-bit immediates. */
.macro ak_csrr rd, csr
  .insn i 0x73, 2, \rd, x0, (\csr) - (((\csr) & 0x800) << 1)
.endm

/* The rd and rs1 fields carry the slot and descriptor mask as numbers */
.macro ak_issue unit, op, slot, mask
  .insn r AK_OPC_ISSUE, \unit, \op, x\slot, x\mask, x0
.endm

#else

/* ============================================================================
 * C wrappers
 * ============================================================================ */

#include <stdint.h>

#define AK_STR2(x) #x
#define AK_STR(x)  AK_STR2(x)

static inline void ak_yield(void)
{
  __asm__ volatile(".insn r 0x0B, 0, 0, x0, x0, x0" ::: "memory");
}

static inline uint32_t ak_wait(uint32_t mask)
{
  uint32_t taken;
  __asm__ volatile(".insn r 0x0B, 0, 1, %0, %1, x0" : "=r"(taken) : "r"(mask) : "memory");
  return taken;
}

static inline void ak_vwait(uint32_t units)
{
  __asm__ volatile(".insn r 0x0B, 0, 2, x0, %0, x0" ::"r"(units) : "memory");
}

static inline void ak_post(uint32_t ctx)
{
  __asm__ volatile(".insn r 0x0B, 0, 3, x0, %0, x0" ::"r"(ctx) : "memory");
}

static inline void ak_done(void)
{
  __asm__ volatile(".insn r 0x0B, 0, 4, x0, x0, x0" ::: "memory");
}

static inline void ak_rearm(uint32_t cycles)
{
  __asm__ volatile(".insn r 0x0B, 0, 5, x0, %0, x0" ::"r"(cycles) : "memory");
}

static inline void ak_abort(uint32_t group)
{
  __asm__ volatile(".insn r 0x0B, 0, 6, x0, %0, x0" ::"r"(group) : "memory");
}

static inline void ak_claim(uint32_t bank)
{
  __asm__ volatile(".insn r 0x0B, 1, 0, x0, %0, x0" ::"r"(bank) : "memory");
}

static inline void ak_give(uint32_t bank, uint32_t group)
{
  __asm__ volatile(".insn r 0x0B, 1, 1, x0, %0, %1" ::"r"(bank), "r"(group) : "memory");
}

static inline void ak_release(uint32_t bank)
{
  __asm__ volatile(".insn r 0x0B, 1, 2, x0, %0, x0" ::"r"(bank) : "memory");
}

/* Slot, word and clear must be constants */
#define AK_VRES(slot, word, clear)                                              \
  ({                                                                            \
    uint32_t value_;                                                            \
    __asm__ volatile(".insn r 0x0B, 2, " AK_STR(((clear) << 4 | (word) << 2 | (slot))) \
                     ", %0, x0, x0"                                             \
                     : "=r"(value_)::"memory");                                 \
    value_;                                                                     \
  })

#define AK_SETDESC(n, word0, word1)                                             \
  __asm__ volatile(".insn r 0x2B, 0, " AK_STR(n) ", x0, %0, %1" ::"r"(word0), "r"(word1))

#define AK_SETPARAM(n, value) \
  __asm__ volatile(".insn r 0x2B, 1, " AK_STR(n) ", x0, %0, x0" ::"r"(value))

#define AK_ISSUE(unit, op, slot, mask) \
  __asm__ volatile(".insn r 0x7B, " AK_STR(unit) ", " AK_STR(op) ", x" AK_STR(slot) ", x" AK_STR(mask) ", x0" ::: "memory")

#endif /* __ASSEMBLER__ */

#endif /* AK_ISA_H */
