// =============================================================================
// ak_model_ctl.cpp : controller instruction execution
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

namespace {

uint32_t field(uint32_t value, int hi, int lo) { return (value >> lo) & ((1u << (hi - lo + 1)) - 1); }

int32_t sext(uint32_t value, int width) {
  uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

bool csr_known(uint32_t csr) {
  switch (csr) {
    case 0xc00: case 0xc80: case 0xc01: case 0xc81: case 0xc02: case 0xc82:
    case 0xf14: case 0xfc0: case 0xfc1:
      return true;
    default:
      return false;
  }
}

}  // namespace

// =============================================================================
// One instruction
// =============================================================================

// With commit false nothing is changed, so the call can ask what the next
// instruction of a context would do. Values the model cannot know (cycle
// count, volatile registers) are taken from the seen record when given.
Step Model::execute(int ctx, bool commit, const Retire *seen) {
  Context &c = ctx_[ctx];
  seen_ = seen;
  Step s;
  const uint32_t pc = c.pc;
  s.rec.pc = pc;

  auto fault = [&](int cause, uint32_t value) {
    s.kind = Step::kFaulted;
    s.fault = cause;
    s.fault_value = value;
    return s;
  };

  // fetch
  if (pc >= kItcmBytes || pc + 2 > kItcmBytes) return fault(kFaultAccess, pc);
  const uint16_t first = fetch_half(pc);
  uint32_t insn = 0;
  if ((first & 3) != 3) {
    bool legal = false;
    s.length = 2;
    s.rec.insn = first;
    insn = expand_compressed(first, legal);
    if (!legal) return fault(kFaultIllegal, first);
  } else {
    if (pc + 4 > kItcmBytes) return fault(kFaultAccess, pc);
    insn = first | static_cast<uint32_t>(fetch_half(pc + 2)) << 16;
    s.rec.insn = insn;
  }
  const uint32_t illegal_value = s.rec.insn;

  // decode
  const uint32_t opcode = field(insn, 6, 0);
  const int rd = field(insn, 11, 7);
  const int funct3 = field(insn, 14, 12);
  const int rs1 = field(insn, 19, 15);
  const int rs2 = field(insn, 24, 20);
  const uint32_t funct7 = field(insn, 31, 25);
  const uint32_t a = rs1 ? c.x[rs1] : 0;
  const uint32_t b = rs2 ? c.x[rs2] : 0;
  const int32_t imm_i = sext(field(insn, 31, 20), 12);
  const int32_t imm_s = sext(field(insn, 31, 25) << 5 | field(insn, 11, 7), 12);
  const int32_t imm_b = sext(field(insn, 31, 31) << 12 | field(insn, 7, 7) << 11 | field(insn, 30, 25) << 5 |
                                 field(insn, 11, 8) << 1,
                             13);
  const int32_t imm_j = sext(field(insn, 31, 31) << 20 | field(insn, 19, 12) << 12 | field(insn, 20, 20) << 11 |
                                 field(insn, 30, 21) << 1,
                             21);

  uint32_t next_pc = pc + s.length;
  bool taken = false;
  bool write_rd = false;
  uint32_t rd_value = 0;

  // deferred effects, applied only on commit
  bool do_store = false;
  uint32_t store_addr = 0;
  int store_size = 0;
  uint32_t store_value = 0;
  Effects effects;

  switch (opcode) {
    // -------------------------------------------------------------------------
    // RV32I and M
    // -------------------------------------------------------------------------
    case 0x37:
      write_rd = true;
      rd_value = insn & 0xfffff000u;
      break;

    case 0x17:
      write_rd = true;
      rd_value = pc + (insn & 0xfffff000u);
      break;

    case 0x6f:
      write_rd = true;
      rd_value = pc + s.length;
      next_pc = pc + imm_j;
      taken = true;
      break;

    case 0x67:
      if (funct3 != 0) return fault(kFaultIllegal, illegal_value);
      write_rd = true;
      rd_value = pc + s.length;
      next_pc = (a + imm_i) & ~1u;
      taken = true;
      break;

    case 0x63: {
      bool cond = false;
      switch (funct3) {
        case 0: cond = a == b; break;
        case 1: cond = a != b; break;
        case 4: cond = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 5: cond = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case 6: cond = a < b; break;
        case 7: cond = a >= b; break;
        default: return fault(kFaultIllegal, illegal_value);
      }
      if (cond) {
        next_pc = pc + imm_b;
        taken = true;
      }
      break;
    }

    case 0x03: {
      int size = 0;
      switch (funct3) {
        case 0: case 4: size = 1; break;
        case 1: case 5: size = 2; break;
        case 2: size = 4; break;
        default: return fault(kFaultIllegal, illegal_value);
      }
      const uint32_t addr = a + imm_i;
      bool pending = false;
      s.may_retry = addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes;
      s.resource = s.may_retry;
      int cause = data_check(ctx, addr, size, false, pending);
      if (cause) return fault(cause, addr);
      if (pending) {
        s.kind = Step::kRetry;
        return s;
      }
      uint32_t word = 0;
      if (addr >= kRegBase && addr < kRegBase + kRegBytes) {
        bool is_volatile = false;
        word = reg_read(addr, is_volatile);
        if (is_volatile) {
          s.volatile_rd = true;
          if (seen) word = seen->rd_value;
        }
      } else {
        word = read_word(addr & ~3u);
        if (addr >= kBankBase && bank_load_volatile(addr & ~3u)) s.volatile_rd = true;
      }
      uint32_t value = word >> (8 * (addr & 3));
      switch (funct3) {
        case 0: value = static_cast<uint32_t>(sext(value & 0xff, 8)); break;
        case 1: value = static_cast<uint32_t>(sext(value & 0xffff, 16)); break;
        case 4: value &= 0xff; break;
        case 5: value &= 0xffff; break;
        default: break;
      }
      if (s.volatile_rd && seen) value = seen->rd_value;
      write_rd = true;
      rd_value = value;
      s.is_load = true;
      s.mem_addr = addr;
      s.mem_size = size;
      break;
    }

    case 0x23: {
      int size = 0;
      switch (funct3) {
        case 0: size = 1; break;
        case 1: size = 2; break;
        case 2: size = 4; break;
        default: return fault(kFaultIllegal, illegal_value);
      }
      const uint32_t addr = a + imm_s;
      bool pending = false;
      s.may_retry = addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes;
      s.resource = s.may_retry;
      int cause = data_check(ctx, addr, size, true, pending);
      if (cause) return fault(cause, addr);
      if (pending) {
        s.kind = Step::kRetry;
        return s;
      }
      const int shift = 8 * (addr & 3);
      const uint32_t lanes = (size == 4) ? 0xf : (size == 2 ? 0x3 : 0x1);
      const uint32_t value_mask = (size == 4) ? 0xffffffffu : (size == 2 ? 0xffffu : 0xffu);
      s.rec.mem_we = true;
      s.rec.mem_addr = addr;
      s.rec.mem_strobe = lanes << (addr & 3);
      s.rec.mem_wdata = (b & value_mask) << shift;
      s.mem_addr = addr;
      s.mem_size = size;
      do_store = true;
      store_addr = addr;
      store_size = size;
      store_value = b & value_mask;
      break;
    }

    case 0x13: {
      const uint32_t shamt = field(insn, 24, 20);
      write_rd = true;
      switch (funct3) {
        case 0: rd_value = a + imm_i; break;
        case 2: rd_value = static_cast<int32_t>(a) < imm_i; break;
        case 3: rd_value = a < static_cast<uint32_t>(imm_i); break;
        case 4: rd_value = a ^ imm_i; break;
        case 6: rd_value = a | imm_i; break;
        case 7: rd_value = a & imm_i; break;
        case 1:
          if (funct7 != 0) return fault(kFaultIllegal, illegal_value);
          rd_value = a << shamt;
          break;
        default:
          if (funct7 == 0) {
            rd_value = a >> shamt;
          } else if (funct7 == 0x20) {
            rd_value = static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt);
          } else {
            return fault(kFaultIllegal, illegal_value);
          }
          break;
      }
      break;
    }

    case 0x33: {
      write_rd = true;
      if (funct7 == 1) {
        const int64_t sa = static_cast<int32_t>(a);
        const int64_t sb = static_cast<int32_t>(b);
        const uint64_t ua = a;
        const uint64_t ub = b;
        const int32_t ia = static_cast<int32_t>(a);
        const int32_t ib = static_cast<int32_t>(b);
        if (funct3 >= 4) {
          s.may_retry = true;
          s.resource = true;
          s.is_divide = true;
        }
        switch (funct3) {
          case 0: rd_value = static_cast<uint32_t>(sa * sb); break;
          case 1: rd_value = static_cast<uint32_t>(static_cast<uint64_t>(sa * sb) >> 32); break;
          case 2: rd_value = static_cast<uint32_t>(static_cast<uint64_t>(sa * static_cast<int64_t>(ub)) >> 32); break;
          case 3: rd_value = static_cast<uint32_t>((ua * ub) >> 32); break;
          case 4:
            if (b == 0) rd_value = 0xffffffffu;
            else if (ia == INT32_MIN && ib == -1) rd_value = a;
            else rd_value = static_cast<uint32_t>(ia / ib);
            break;
          case 5: rd_value = b == 0 ? 0xffffffffu : a / b; break;
          case 6:
            if (b == 0) rd_value = a;
            else if (ia == INT32_MIN && ib == -1) rd_value = 0;
            else rd_value = static_cast<uint32_t>(ia % ib);
            break;
          default: rd_value = b == 0 ? a : a % b; break;
        }
        break;
      }
      if (funct7 != 0 && !(funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) return fault(kFaultIllegal, illegal_value);
      switch (funct3) {
        case 0: rd_value = funct7 ? a - b : a + b; break;
        case 1: rd_value = a << (b & 31); break;
        case 2: rd_value = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 3: rd_value = a < b; break;
        case 4: rd_value = a ^ b; break;
        case 5:
          rd_value = funct7 ? static_cast<uint32_t>(static_cast<int32_t>(a) >> (b & 31)) : a >> (b & 31);
          break;
        case 6: rd_value = a | b; break;
        default: rd_value = a & b; break;
      }
      break;
    }

    case 0x0f:
      if (funct3 > 1) return fault(kFaultIllegal, illegal_value);
      break;

    case 0x73: {
      if (funct3 == 0) {
        if (insn == 0x00100073) return fault(kFaultEbreak, pc);
        return fault(kFaultIllegal, illegal_value);
      }
      if (funct3 == 4) return fault(kFaultIllegal, illegal_value);
      const uint32_t csr = field(insn, 31, 20);
      const bool writes = (funct3 & 3) == 1 || rs1 != 0;
      if (!csr_known(csr) || writes) return fault(kFaultIllegal, illegal_value);
      write_rd = true;
      switch (csr) {
        case 0xf14: rd_value = ctx; break;
        case 0xfc0: rd_value = c.group; break;
        case 0xfc1: rd_value = grp_[c.group].epoch; break;
        case 0xc02: rd_value = static_cast<uint32_t>(c.instret); break;
        case 0xc82: rd_value = static_cast<uint32_t>(c.instret >> 32); break;
        case 0xc80: case 0xc81: rd_value = 0; break;
        default:
          s.volatile_rd = true;
          rd_value = now_;
          if (seen) rd_value = seen->rd_value;
          break;
      }
      break;
    }

    // -------------------------------------------------------------------------
    // Custom instructions
    // -------------------------------------------------------------------------
    case 0x0b:
      if (!custom_task(ctx, insn, s, write_rd, rd_value, effects)) return s;
      break;

    case 0x2b: {
      if ((funct7 & ~3u) != 0 || funct3 > 1) return fault(kFaultIllegal, illegal_value);
      const int index = funct7 & 3;
      if (funct3 == 0) {
        effects.push_back([&c, index, a, b] {
          c.desc[index][0] = a;
          c.desc[index][1] = b;
        });
      } else {
        effects.push_back([&c, index, a] { c.param[index] = a; });
      }
      break;
    }

    case 0x5b: {
      if (funct3 > 1) return fault(kFaultIllegal, illegal_value);
      const int level = funct3;
      Loop loop;
      loop.start = pc + 4;
      loop.end = pc + imm_i;
      loop.count = a;
      effects.push_back([&c, level, loop] { c.loop[level] = loop; });
      break;
    }

    case 0x7b:
      if (!custom_issue(ctx, insn, s, effects)) return s;
      break;

    default:
      return fault(kFaultIllegal, illegal_value);
  }

  // alignment of a taken target
  if (taken && (next_pc & 1)) return fault(kFaultMisalign, next_pc);

  // hardware loops, inner level first; a taken branch or jump at the end
  // address goes to its target but still uses up one iteration
  for (int level = 1; level >= 0; --level) {
    const Loop &loop = c.loop[level];
    if (pc == loop.end && loop.count > 1) {
      if (!taken) next_pc = loop.start;
      const int l = level;
      effects.push_back([&c, l] { c.loop[l].count--; });
      break;
    }
  }

  // record
  if (write_rd && rd != 0) {
    s.rec.rd_we = true;
    s.rec.rd = rd;
    s.rec.rd_value = rd_value;
  }
  s.next_pc = next_pc;
  s.taken = taken;
  if (!commit) return s;

  // commit
  if (do_store) store(ctx, store_addr, store_size, store_value);
  for (auto &effect : effects) effect();
  if (s.rec.rd_we) c.x[rd] = rd_value;
  c.pc = next_pc;
  c.instret++;
  return s;
}

// =============================================================================
// Data access checks
// =============================================================================

int Model::data_check(int ctx, uint32_t addr, int size, bool write, bool &pending) const {
  pending = false;
  if (addr % size) return kFaultMisalign;
  if (addr >= kMapEnd) return kFaultAccess;
  if (addr >= kDtcmBase && addr < kDtcmBase + kDtcmBytes) return kFaultNone;
  if (addr >= kRegBase && addr < kRegBase + kRegBytes) {
    if (size != 4) return kFaultAccess;
    return reg_access(addr, write) ? kFaultAccess : kFaultNone;
  }
  if (addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes) {
    if (size != 4) return kFaultAccess;
    const int bank = (addr - kBankBase) / kBankBytes;
    const Owner mine{kOwnGroup, ctx_[ctx].group};
    if (banks_[bank].owner == mine) return kFaultNone;
    if ((aborting_ >> mine.id & 1) && (killed_banks_[mine.id] >> bank & 1)) return kFaultNone;
    if (owner_final(bank) == mine) {
      pending = true;
      return kFaultNone;
    }
    return kFaultScalar;
  }
  return kFaultAccess;
}

void Model::store(int ctx, uint32_t addr, int size, uint32_t value) {
  (void)ctx;
  if (addr >= kRegBase && addr < kRegBase + kRegBytes) {
    ctl_store_ = true;
    reg_write(addr, value);
    ctl_store_ = false;
    return;
  }
  for (int i = 0; i < size; ++i) write_byte(addr + i, static_cast<uint8_t>(value >> (8 * i)));
}

}  // namespace ak
