// =============================================================================
// ak_model_timing.cpp : controller cycle estimate per instruction
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

namespace {

constexpr uint32_t kRegEnd  = kRegBase + 0x1000;
constexpr uint32_t kBankEnd = kBankBase + 0x10000;
constexpr uint32_t kDtcmEnd = kDtcmBase + kDtcmBytes;

uint32_t bits(uint32_t value, int high, int low) { return (value >> low) & ((1u << (high - low + 1)) - 1); }

// Registers read by an instruction, zero where the format has none
void sources(uint32_t insn, int &rs1, int &rs2) {
  const uint32_t opcode = bits(insn, 6, 0);
  rs1 = static_cast<int>(bits(insn, 19, 15));
  rs2 = static_cast<int>(bits(insn, 24, 20));
  switch (opcode) {
    case 0x33: case 0x23: case 0x63:
    case 0x0b: case 0x2b: case 0x7b:
      break;
    case 0x13: case 0x03: case 0x67: case 0x5b:
      rs2 = 0;
      break;
    case 0x73:
      rs2 = 0;
      if (bits(insn, 14, 14)) rs1 = 0;
      break;
    default:
      rs1 = 0;
      rs2 = 0;
      break;
  }
}

bool writes_rd(uint32_t insn) {
  switch (bits(insn, 6, 0)) {
    case 0x23: case 0x63: return false;
    default: return bits(insn, 11, 7) != 0;
  }
}

bool is_multiply(uint32_t insn) { return bits(insn, 6, 0) == 0x33 && bits(insn, 31, 25) == 1 && bits(insn, 14, 12) < 4; }

// Register window ranges that ak_cfg answers itself: global, breakpoints and
// the reserved DMA range
bool local_register(uint32_t addr) {
  const uint32_t offset = addr - kRegBase;
  return offset < 0x100 || (offset >= 0x300 && offset < 0x400) || (offset >= 0xb00 && offset < 0xc00);
}

}  // namespace

// =============================================================================
// Charge
// =============================================================================

uint32_t CtlTiming::charge(int ctx, const Step &step, uint32_t now) {
  uint32_t insn = step.rec.insn;
  if ((insn & 3) != 3) {
    bool legal = false;
    insn = expand_compressed(static_cast<uint16_t>(insn), legal);
  }
  Pending &p = pending_[ctx];
  const bool follows = last_ctx_ == ctx;
  const bool leaves = step.kind != Step::kRetired || step.yield || step.stop;
  last_ctx_ = leaves ? -1 : ctx;

  uint32_t cost = 1;
  int rs1 = 0;
  int rs2 = 0;
  sources(insn, rs1, rs2);
  const int rd = writes_rd(insn) ? static_cast<int>(bits(insn, 11, 7)) : 0;
  const bool memory = step.is_load || step.rec.mem_we;
  const uint32_t addr = step.is_load ? step.mem_addr : step.rec.mem_addr;

  // ID stalls behind the instruction just before, ak_ctl.rst 3.2
  uint32_t hazard = 0;
  if (follows && p.load_rd != 0 && (rs1 == p.load_rd || rs2 == p.load_rd)) hazard = 1;
  if (follows && p.subword_store && memory) hazard = 1;
  p.load_rd = 0;
  p.subword_store = false;

  // divide in flight: dependents and the next divide issue in the cycle
  // after the quotient's return slot, 35 cycles after the divide, and the
  // slot itself is charged to the divide (ak_ctl.rst 8)
  uint32_t divide = 0;
  if (p.divide_ready > now) {
    const bool depends = p.divide_rd != 0 && (rs1 == p.divide_rd || rs2 == p.divide_rd || rd == p.divide_rd);
    if (depends || step.is_divide) divide = p.divide_ready - now;
  }
  // a multiply reads its operands from the register file, so it waits in
  // ID until their producers of this context are in WB (ak_ctl.rst 3.2)
  if (is_multiply(insn)) {
    uint32_t operand = 0;
    for (const int rs : {rs1, rs2}) {
      if (rs == 0 || !p.written[rs]) continue;
      const uint32_t ready = p.written_at[rs] + kMulOperand;
      if (ready > now) operand = std::max(operand, ready - now);
    }
    if (operand > hazard + divide) hazard = operand - divide;
  }

  const uint32_t issue = now + hazard + divide;
  if (step.is_divide && step.kind == Step::kRetired) {
    p.divide_ready = now + divide + kDivide + 1;
    p.divide_rd = rd;
    divide += 1;
  }

  // EX cycle of each register's last producer, the quotient's return slot
  // for a divide
  if (step.kind == Step::kRetired && rd != 0) {
    p.written[rd] = true;
    p.written_at[rd] = step.is_divide ? p.divide_ready - 1 : issue;
  }

  // taken branch, jump and loop redirect fetch (ak_ctl.rst 3.3)
  uint32_t redirect = 0;
  if (step.kind == Step::kRetired && (step.taken || bits(insn, 6, 0) == 0x5b)) redirect = 1;

  // bank and register accesses wait in MEM for their response (ak_mem.rst
  // 5.2, ak_cfg.rst 3.2)
  uint32_t bank = 0;
  uint32_t reg = 0;
  if (addr >= kBankBase && addr < kBankEnd && (memory || step.kind == Step::kRetry)) {
    if (step.kind != Step::kRetired) bank = kBankRefused + 1;
    else bank = step.is_load ? kBankRead : kBankWrite;
  } else if (addr >= kRegBase && addr < kRegEnd && memory) {
    reg = local_register(addr) ? kRegLocal : kRegForwarded;
  }

  if (step.kind == Step::kRetired) {
    if ((step.is_load && rd != 0) || is_multiply(insn)) p.load_rd = rd;
    if (step.rec.mem_we && addr >= kDtcmBase && addr < kDtcmEnd && step.mem_size < 4) p.subword_store = true;
  }

  // the next context issues two cycles after the leaving instruction
  // (ak_ctl.rst 5.2)
  const uint32_t leave = leaves ? kSwitch : 0;

  cost += hazard + divide + redirect + bank + reg + leave;
  cycles += cost;
  instructions += step.kind == Step::kRetired ? 1 : 0;
  hazard_cycles += hazard;
  divide_cycles += divide;
  redirect_cycles += redirect;
  bank_cycles += bank;
  reg_cycles += reg;
  switch_cycles += leave;
  return cost;
}

}  // namespace ak
