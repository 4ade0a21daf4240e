// =============================================================================
// ak_model_regs.cpp : register space and APB accesses
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

namespace {

constexpr uint32_t kDfeBase   = 0x900;
constexpr uint32_t kDfeEnd    = 0x9ff;
constexpr uint32_t kDfeGain   = 0x980;
constexpr uint32_t kBankRegs  = 0xa00;
constexpr uint32_t kChanHome  = 0xa80;
constexpr uint32_t kBankEnd   = 0xaff;

// channel register offsets
constexpr uint32_t kCapCtrl    = 0x00;
constexpr uint32_t kCapCfg     = 0x04;
constexpr uint32_t kCapBanks   = 0x08;
constexpr uint32_t kCapPre     = 0x0c;
constexpr uint32_t kCapWmark   = 0x10;
constexpr uint32_t kCapTrig    = 0x14;
constexpr uint32_t kCapRel     = 0x18;
constexpr uint32_t kCapWridx   = 0x1c;
constexpr uint32_t kCapTrigidx = 0x20;
constexpr uint32_t kCapFill    = 0x24;
constexpr uint32_t kCapDrop    = 0x28;
constexpr uint32_t kCapStat    = 0x2c;
constexpr uint32_t kDetCfg     = 0x30;
constexpr uint32_t kDetThr     = 0x34;
constexpr uint32_t kDetNf      = 0x38;
constexpr uint32_t kDetStat    = 0x3c;
constexpr uint32_t kAgcBase    = 0x9a0;
constexpr uint32_t kAgcCfg     = 0x0;
constexpr uint32_t kAgcHi      = 0x4;
constexpr uint32_t kAgcLo      = 0x8;

}  // namespace

void Model::reset_registers() {
  for (Channel &ch : chan_) ch = Channel();
  gain_ = 0;
  agc_pending_.clear();
  gain_log_.clear();
  cfg_regs_.fill(0);
  bp_pc_.fill(0);
  timer_due_.fill(0);
  timer_posts_.clear();
  bp_ctrl_.fill(0);
  dma_stop_ = 0;
  halt_pending_ = 0;
  step_pending_ = 0;
  step_unsure_ = 0;
}

uint32_t Model::bank_stat_word(int bank) const {
  const Bank &bk = banks_[bank];
  const Owner fin = owner_final(bank);
  const uint32_t next = static_cast<uint32_t>(ticket_next_[bank]) & 7;
  const uint32_t serve = (ticket_next_[bank] - static_cast<int>(bk.queue.size())) & 7;
  return static_cast<uint32_t>(bk.owner.encode()) | static_cast<uint32_t>(fin.encode()) << 8 |
         static_cast<uint32_t>(bk.home.encode()) << 16 | next << 24 | serve << 28;
}

// =============================================================================
// Register map
// =============================================================================

// 0 for a legal access, 1 for an error response
int Model::reg_access(uint32_t addr, bool write) const {
  const uint32_t offset = addr - kRegBase;
  if (reg_error_from_ && offset >= reg_error_from_) return 1;
  if (offset >= kDfeBase && offset <= kDfeEnd) {
    if (offset == kDfeGain) return 0;
    if (offset >= kAgcBase && offset < kAgcBase + 0x20) return (offset & 0xf) <= kAgcLo ? 0 : 1;
    if (offset >= kDfeBase + 0x80) return 1;
    const int c = (offset - kDfeBase) / 0x40;
    const uint32_t reg = (offset - kDfeBase) % 0x40;
    if (write && (reg == kCapWridx || reg == kCapTrigidx || reg == kCapFill || reg == kCapDrop ||
                  reg == kDetNf || reg == kDetStat)) {
      return 1;
    }
    if (write && chan_[c].enable && (reg == kCapCfg || reg == kCapBanks || reg == kDetCfg)) return 1;
    return 0;
  }
  if (offset >= kBankRegs && offset <= kBankEnd) {
    if (offset == kChanHome) return write ? 1 : 0;
    if (offset >= kBankRegs + 8 * kBanks) return 1;
    if (write && (offset & 4) == 0) return 1;
    return 0;
  }
  return cfg_access(offset, write);
}

uint32_t Model::reg_read(uint32_t addr, bool &is_volatile) {
  const uint32_t offset = addr - kRegBase;
  is_volatile = false;

  // front end
  if (offset >= kDfeBase && offset <= kDfeEnd) {
    if (offset == kDfeGain) {
      is_volatile = true;
      return gain_at(now_);
    }
    if (offset >= kAgcBase) {
      const Channel &agc = chan_[((offset - kAgcBase) / 0x10) & 1];
      switch (offset & 0xf) {
        case kAgcCfg: return agc.agc_cfg;
        case kAgcHi: return agc.agc_hi;
        default: return agc.agc_lo;
      }
    }
    const int c = ((offset - kDfeBase) / 0x40) & 1;
    const Channel &ch = chan_[c];

    // WR, BASE, FILL, TRIG, HELD and ABORT_WAIT read zero while disabled,
    // DROP and the sticky flags keep their values until the next enable
    if (!ch.enable) {
      const bool settled = now_ - ch.disabled_at > kDisableSettle;
      switch ((offset - kDfeBase) % 0x40) {
        case kCapRel: case kCapWridx: case kCapTrigidx: case kCapFill: return 0;
        case kCapDrop:
          is_volatile = !settled;
          return ch.drop;
        case kCapStat:
          is_volatile = !settled;
          return static_cast<uint32_t>(ch.state) | ch.stat_flags;
        default: break;
      }
    }

    switch ((offset - kDfeBase) % 0x40) {
      case kCapCtrl: return ch.enable;
      case kCapCfg: return ch.cfg_raw;
      case kCapBanks: return ch.banks_raw;
      case kCapPre: return ch.pre;
      case kCapWmark: return ch.wmark;
      case kCapRel: return ch.base;
      case kCapWridx: is_volatile = true; return ch.wr;
      case kCapTrigidx: return ch.trig;
      case kCapFill: is_volatile = true; return ch.fill;
      case kCapDrop: is_volatile = true; return ch.drop;
      case kCapStat:
        is_volatile = true;
        return static_cast<uint32_t>(ch.state) | (ch.held ? 1u << 4 : 0) | (ch.abort_wait ? 1u << 5 : 0) |
               (ch.search_from ? 1u << 6 : 0) | ch.stat_flags;
      case kDetCfg: return ch.det_cfg;
      case kDetThr: return ch.det_thr;
      case kDetNf: is_volatile = true; return static_cast<uint32_t>(ch.nf) & 0x1fffffff;
      case kDetStat:
        is_volatile = true;
        return static_cast<uint32_t>(ch.det_state) | (ch.det_count & 0xff) << 8 | ch.fires << 16;
      default: return 0;
    }
  }

  // banks
  if (offset >= kBankRegs && offset <= kBankEnd) {
    is_volatile = true;
    if (offset == kChanHome) {
      uint32_t home = 0;
      for (int c = 0; c < kChannels; ++c) {
        bool back = true;
        for (const Bank &bk : banks_) {
          if (bk.home == Owner{kOwnChan, c} && (bk.owner != Owner{kOwnChan, c} || !bk.queue.empty())) back = false;
        }
        if (back) home |= 1u << c;
      }
      return home;
    }
    const int bank = ((offset - kBankRegs) / 8) & 15;
    if (offset & 4) {
      const Owner home = banks_[bank].home;
      return home.kind == kOwnChan ? (1u << 8) | static_cast<uint32_t>(home.id & 1) : 0;
    }
    return bank_stat_word(bank);
  }

  return cfg_read(offset, is_volatile);
}

bool Model::reg_write(uint32_t addr, uint32_t value) {
  if (reg_access(addr, true)) return false;
  const uint32_t offset = addr - kRegBase;

  // front end
  if (offset >= kDfeBase && offset <= kDfeEnd) {
    if (!(ctl_store_ && (offset - kDfeBase) % 0x40 == kCapTrig && offset < kDfeGain)) capture_foreign();
    if (offset == kDfeGain) {
      gain_write(now_ - (ctl_store_ ? kWindowTaken : kApbTaken), value & 0x3f3f3f3f);
      return true;
    }
    if (offset >= kAgcBase) {
      Channel &agc = chan_[((offset - kAgcBase) / 0x10) & 1];
      switch (offset & 0xf) {
        case kAgcCfg: agc.agc_cfg = value & 0xffff3ff1; break;
        case kAgcHi: agc.agc_hi = value & 0x1fffffff; break;
        default: agc.agc_lo = value & 0x1fffffff; break;
      }
      return true;
    }
    const int c = ((offset - kDfeBase) / 0x40) & 1;
    Channel &ch = chan_[c];
    switch ((offset - kDfeBase) % 0x40) {
      case kCapCtrl:
        if ((value & 1) && !ch.enable) {
          ch.enable = true;
          ch.state = kChanArming;
          ch.enabled_at = now_;
          ch.trigger_due = false;
          ch.triggered = false;
          for (int k = 0; k < 32; ++k) {
            ch.delay_i[k] = ch.delay_q[k] = 0;
            ch.win_cr[k] = ch.win_ci[k] = ch.win_p[k] = 0;
          }
          ch.samples = 0;
          ch.sum_cr = ch.sum_ci = ch.sum_p = ch.nf = 0;
          ch.det_state = 0;
          ch.det_count = 0;
          ch.search_from = ch.search_decide = ch.search_mute = false;
          ch.fires = 0;
          ch.settle = 0;
          ch.wr = ch.base = ch.fill = ch.intact = ch.trig = ch.drop = 0;
          ch.held = false;
          ch.age = 0;
          ch.abort_wait = false;
          ch.stat_flags = 0;
          ch.wmark_flag = false;
          ch.wmark_log.clear();
          const uint32_t mask = ring_mask(c);
          for (int bank = 0; bank < kBanks; ++bank) {
            Bank &bk = banks_[bank];
            if ((mask >> bank & 1) && bk.owner.kind == kOwnFree && bk.home.kind == kOwnFree && bk.queue.empty()) {
              bk.owner = bk.home = Owner{kOwnChan, c};
            }
          }
          capture_update(c);
        } else if (!(value & 1) && ch.enable) {
          ch.enable = false;
          ch.disabled_at = now_;
          agc_pending_.erase(std::remove_if(agc_pending_.begin(), agc_pending_.end(),
                                            [c](const AgcStep &agc) { return agc.chan == c; }),
                             agc_pending_.end());
          ch.state = kChanDisabled;
          ch.search_from = ch.search_decide = ch.search_mute = false;
          for (Bank &bk : banks_) {
            if (bk.home == Owner{kOwnChan, c}) {
              if (bk.owner == Owner{kOwnChan, c}) bk.owner = Owner();
              bk.home = Owner();
            }
          }
        }
        return true;
      case kCapCfg:
        ch.cfg_raw = value & 0x1f1f;
        ch.ports = value & 0x1f;
        ch.group = (value >> 8) & 0x1f;
        return true;
      case kCapBanks:
        ch.banks_raw = value & 0xfffff;
        for (int p = 0; p < 5; ++p) ch.bank[p] = (value >> (4 * p)) & 0xf;
        return true;
      case kCapPre: ch.pre = value & 0x3ff; return true;
      case kCapWmark:
        if (ctl_store_) {
          capture_wmark_late(c, value);
          return true;
        }
        ch.wmark = value & 0x7ff;
        capture_update(c);
        return true;
      case kCapTrig:
        if (ctl_store_) capture_trig_late(c, value);
        else capture_trig(c, value);
        return true;
      case kDetCfg: ch.det_cfg = value & 0x0f1f1f17; return true;
      case kDetThr: ch.det_thr = value; return true;
      case kCapRel: {
        if (ctl_store_) {
          capture_release_late(c, value);
          return true;
        }
        const uint32_t amount = ((value & 0xffff) - ch.base) & 0xffff;
        if ((ch.state == kChanHanding || ch.state == kChanTriggered) && amount <= ch.fill) {
          ch.base = value & 0xffff;
          ch.fill -= amount;
          capture_update(c);
        } else {
          ch.stat_flags |= 1u << 9;
        }
        return true;
      }
      case kCapStat:
        ch.stat_flags &= ~(value & 0x700);
        return true;
      default:
        return true;
    }
  }

  // bank home binding
  if (offset >= kBankRegs && offset <= kBankEnd) {
    capture_foreign();
    const int bank = ((offset - kBankRegs) / 8) & 15;
    Bank &bk = banks_[bank];
    if (value & (1u << 8)) {
      if (bk.owner.kind != kOwnFree || bk.home.kind != kOwnFree || !bk.queue.empty()) return false;
      bk.owner = bk.home = Owner{kOwnChan, static_cast<int>(value & 1)};
    } else {
      if (bk.home.kind != kOwnChan || bk.owner != bk.home) return false;
      bk.owner = Owner();
      bk.home = Owner();
    }
    for (int c = 0; c < kChannels; ++c) capture_update(c);
    return true;
  }

  cfg_write(offset, value);
  return true;
}

// =============================================================================
// APB
// =============================================================================

int Model::apb_write(uint32_t addr, uint32_t data, uint32_t strobe) {
  addr &= 0xfffff;
  if (addr & 3) return 1;
  const bool memory = addr < kItcmBytes || (addr >= kDtcmBase && addr < kDtcmBase + kDtcmBytes) ||
                      (addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes);
  if (memory) {
    for (int i = 0; i < 4; ++i) {
      if (strobe >> i & 1) write_byte(addr + i, static_cast<uint8_t>(data >> (8 * i)));
    }
    return 0;
  }
  if (addr >= kRegBase && addr < kRegBase + kRegBytes) {
    if ((strobe & 0xf) != 0xf) return 1;
    return reg_write(addr, data) ? 0 : 1;
  }
  return 1;
}

// Returns 2 when the value depends on timing the model does not know
int Model::apb_read(uint32_t addr, uint32_t &data) {
  addr &= 0xfffff;
  data = 0;
  if (addr & 3) return 1;
  const bool memory = addr < kItcmBytes || (addr >= kDtcmBase && addr < kDtcmBase + kDtcmBytes) ||
                      (addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes);
  if (memory) {
    data = read_word(addr);
    return word_known(addr) ? 0 : 2;
  }
  if (addr >= kRegBase && addr < kRegBase + kRegBytes) {
    if (reg_access(addr, false)) return 1;
    bool is_volatile = false;
    data = reg_read(addr, is_volatile);
    if (cfg_apb_settling(addr - kRegBase)) is_volatile = true;
    return is_volatile ? 2 : 0;
  }
  return 1;
}

}  // namespace ak
