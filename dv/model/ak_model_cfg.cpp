// =============================================================================
// ak_model_cfg.cpp : global, context, group and timer registers
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

namespace {

// global
constexpr uint32_t kId        = 0x000;
constexpr uint32_t kCtrl      = 0x004;
constexpr uint32_t kStatus    = 0x008;
constexpr uint32_t kTime      = 0x00c;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kIrqSet    = 0x018;
constexpr uint32_t kPost      = 0x01c;
constexpr uint32_t kIdValue   = 0x414b0100;

// ranges
constexpr uint32_t kCtxBase   = 0x100;
constexpr uint32_t kBpBase    = 0x300;
constexpr uint32_t kGrpBase   = 0x400;
constexpr uint32_t kTmrBase   = 0x800;
constexpr uint32_t kDmaBase   = 0xb00;
constexpr uint32_t kUnmapped  = 0xc00;

// context block
constexpr uint32_t kCtxCtrl       = 0x00;
constexpr uint32_t kCtxStatus     = 0x04;
constexpr uint32_t kCtxPc         = 0x08;
constexpr uint32_t kCtxSp         = 0x0c;
constexpr uint32_t kCtxGroup      = 0x10;
constexpr uint32_t kCtxWake       = 0x14;
constexpr uint32_t kCtxCycles     = 0x18;
constexpr uint32_t kCtxEvents     = 0x1c;
constexpr uint32_t kCtxFaultCause = 0x20;
constexpr uint32_t kCtxFaultPc    = 0x24;
constexpr uint32_t kCtxFaultValue = 0x28;
constexpr uint32_t kCtxJobs       = 0x2c;

// group block
constexpr uint32_t kGrpDeadline = 0x00;
constexpr uint32_t kGrpSched    = 0x04;
constexpr uint32_t kGrpAbs      = 0x08;
constexpr uint32_t kGrpStatus   = 0x0c;
constexpr uint32_t kGrpMisses   = 0x10;
constexpr uint32_t kGrpAborts   = 0x14;
constexpr uint32_t kGrpMinSlack = 0x18;
constexpr uint32_t kGrpCmd      = 0x1c;

enum Access { kNone, kRw, kRo, kWo };

}  // namespace

// =============================================================================
// Map
// =============================================================================

int Model::cfg_kind(uint32_t offset) const {
  if (offset < kCtxBase) return offset <= kPost ? (offset == kId || offset == kStatus || offset == kTime ? kRo
                                                   : offset == kIrqSet || offset == kPost ? kWo : kRw)
                                                : kNone;
  if (offset < kBpBase) {
    const uint32_t reg = (offset - kCtxBase) % 0x40;
    if (reg > kCtxJobs) return kNone;
    if (reg == kCtxCtrl) return kWo;
    if (reg == kCtxStatus || reg >= kCtxEvents) return kRo;
    return kRw;
  }
  if (offset < kGrpBase) return (offset < kBpBase + 0x40 && (offset & 0xf) <= 4) ? kRw : kNone;
  if (offset < kTmrBase) {
    const uint32_t reg = (offset - kGrpBase) % 0x20;
    if (reg == kGrpCmd) return kWo;
    if (reg == kGrpDeadline || reg == kGrpSched) return kRw;
    return kRo;
  }
  if (offset < 0x900) {
    if (offset >= kTmrBase + 0x40) return kNone;
    const uint32_t reg = offset & 0xf;
    return reg == 0x8 ? kRo : (reg <= 4 ? kRw : kNone);
  }
  if (offset >= kDmaBase && offset < kUnmapped) return kRw;
  return kNone;
}

int Model::cfg_access(uint32_t offset, bool write) const {
  const int kind = cfg_kind(offset);
  if (kind == kNone) return 1;
  if (write && kind == kRo) return 1;
  return 0;
}

// =============================================================================
// Reads
// =============================================================================

// A context that stopped retiring a while ago at a faulting instruction or an
// ebreak, with no other context retiring since, has not been seen to leave.
// The fault is applied before its registers are read.
void Model::settle_context(int ctx) {
  Context &c = ctx_[ctx];
  if (running_ != ctx || c.state != kRunning || now_ - c.retired_at < kFaultSettle) return;

  // a pending halt takes the context after its current instruction at the
  // latest (registers.rst section 3), so it has left by now
  if ((halt_pending_ >> ctx & 1) && now_ - c.retired_at >= kHaltSettle) {
    halt_pending_ &= ~(1u << ctx);
    c.state = kHalted;
    irq_status_ |= kIrqDebug;
    running_ = -1;
    return;
  }
  const Step step = execute(ctx, false, nullptr);
  if (step.kind == Step::kFaulted) {
    apply_fault(ctx, step);
  } else if (step.kind == Step::kRetry) {
    // a wait, vwait or retry with no later record has left the controller,
    // and a pending halt takes it as it leaves
    c.state = kWaiting;
    c.wait_mask = step.wait_mask;
    c.wait_units = step.wait_units;
    if (halt_pending_ >> ctx & 1) {
      halt_pending_ &= ~(1u << ctx);
      c.state = kHalted;
      irq_status_ |= kIrqDebug;
    }
  } else {
    return;
  }
  running_ = -1;
}

uint32_t Model::cfg_read(uint32_t offset, bool &is_volatile) {
  is_volatile = false;
  if (cfg_kind(offset) == kWo) return 0;

  // global
  if (offset < kCtxBase) {
    switch (offset) {
      case kId: return kIdValue;
      case kCtrl: return dma_stop_;
      case kStatus: is_volatile = true; return jobs_.empty() ? 0x7 : 0x2;
      case kTime: is_volatile = true; return now_;
      case kIrqStatus: is_volatile = true; return irq_status_;
      case kIrqEnable: return irq_enable_;
      default: return 0;
    }
  }

  // contexts
  if (offset < kBpBase) {
    const int n = (offset - kCtxBase) / 0x40;
    settle_context(n);
    const Context &c = ctx_[n];
    switch ((offset - kCtxBase) % 0x40) {
      case kCtxStatus: {
        is_volatile = true;
        uint32_t busy = 0;
        for (int u = 0; u < kUnits; ++u) busy |= (c.outstanding[u] ? 1u : 0u) << u;
        return static_cast<uint32_t>(c.state) | busy << 8;
      }
      case kCtxPc: return c.start_pc;
      case kCtxSp: return c.start_sp;
      case kCtxGroup: return static_cast<uint32_t>(c.group);
      case kCtxWake: return c.wake;
      case kCtxCycles: is_volatile = true; return 0;
      case kCtxEvents: is_volatile = true; return (c.pending & 0xffff) | (c.wait_mask & 0xffff) << 16;
      case kCtxFaultCause: return static_cast<uint32_t>(c.fault.cause);
      case kCtxFaultPc: return c.fault.pc;
      case kCtxFaultValue: return c.fault.value;
      default: {
        is_volatile = true;
        uint32_t jobs = 0;
        for (int u = 0; u < kUnits; ++u) jobs |= static_cast<uint32_t>(c.outstanding[u] & 15) << (4 * u);
        return jobs;
      }
    }
  }

  // breakpoints
  if (offset < kGrpBase) {
    const int k = (offset - kBpBase) / 0x10;
    return (offset & 4) ? bp_ctrl_[k] : bp_pc_[k];
  }

  // groups
  if (offset < kTmrBase) {
    const Group &g = grp_[(offset - kGrpBase) / 0x20];
    switch ((offset - kGrpBase) % 0x20) {
      case kGrpDeadline: return g.rel_deadline;
      case kGrpSched: return static_cast<uint32_t>(g.period) | static_cast<uint32_t>(g.priority) << 4;
      case kGrpAbs: is_volatile = true; return g.deadline;
      case kGrpStatus:
        is_volatile = true;
        return (g.armed ? 1u : 0u) | static_cast<uint32_t>(g.epoch) << 8 |
               static_cast<uint32_t>(g.last_cause) << 16;
      case kGrpMisses: is_volatile = true; return std::min<uint32_t>(g.misses, 0xffff);
      case kGrpAborts:
        if (g.aborts != 0 && now_ - g.aborted_at <= kCountLag) is_volatile = true;
        return std::min<uint32_t>(g.aborts, 0xffff);
      default:
        if (!g.slack_known) is_volatile = true;
        return static_cast<uint32_t>(g.min_slack);
    }
  }

  // timers and the DMA range
  if (offset < 0x900) {
    is_volatile = (offset & 0xf) == 0x8;
    return cfg_regs_[(offset >> 2) & 1023];
  }
  return 0;
}

// A controller load right after the done sees the new minimum, an APB read
// this close to it may not
bool Model::cfg_apb_settling(uint32_t offset) const {
  if (offset < kGrpBase || offset >= kTmrBase || (offset - kGrpBase) % 0x20 != kGrpMinSlack) return false;
  const Group &g = grp_[(offset - kGrpBase) / 0x20];
  return g.done_seen && now_ - g.done_at <= kSlackLag;
}

// =============================================================================
// Writes
// =============================================================================

void Model::cfg_write(uint32_t offset, uint32_t value) {
  // global
  if (offset < kCtxBase) {
    switch (offset) {
      case kCtrl: dma_stop_ = value & 1; break;
      case kIrqStatus: irq_status_ &= ~(value & 0x3f); break;
      case kIrqEnable: irq_enable_ = value & 0x3f; break;
      case kIrqSet: irq_status_ |= value & 0x3f; break;
      case kPost:
        for (int n = 0; n < kContexts; ++n) {
          if (value >> n & 1) post_context(n, kEvSw);
        }
        break;
      default: break;
    }
    return;
  }

  // contexts
  if (offset < kBpBase) {
    const int n = (offset - kCtxBase) / 0x40;
    Context &c = ctx_[n];
    switch ((offset - kCtxBase) % 0x40) {
      case kCtxCtrl:
        settle_context(n);

        // A step that the design may have dropped is not held against it
        // after the next command
        if (step_unsure_ >> n & 1) {
          step_unsure_ &= ~(1u << n);
          step_pending_ &= ~(1u << n);
        }
        if (value & 1) {
          const bool was_halted = c.state == kHalted;
          start_context(n);
          // the skip flag of the halt stays set, so a breakpoint at CTX_PC
          // does not stop the first instruction (registers.rst section 4)
          if (was_halted) {
            halt_pending_ &= ~(1u << n);
            resumed_ |= 1u << n;
          }
        }

        // A leave or a record of the last few cycles that this write explains
        // has already happened in the design.
        if ((value & 2) && explain(n, Deferred::kLeave)) {
          irq_status_ |= kIrqDebug;
          break;
        }
        if ((value & 12) && explain(n, Deferred::kRun)) {
          if (value & 8) {
            explain(n, Deferred::kLeave);
            if (running_ == n) running_ = -1;
            c.state = kHalted;
            irq_status_ |= kIrqDebug;
          }
          break;
        }

        if (value & 2) {
          if (c.state == kReady || c.state == kWaiting) {
            c.state = kHalted;
            irq_status_ |= kIrqDebug;
            halted_at_[n] = now_;
            halted_idle_ |= 1u << n;
            if (value & 8) step_unsure_ |= 1u << n;
          } else if (c.state == kRunning) {
            halt_pending_ |= 1u << n;
            if (value & 8) step_unsure_ |= 1u << n;
          }
        }
        if ((value & 4) && c.state == kHalted) {
          make_ready(n);
          resumed_ |= 1u << n;
        } else if ((value & 4) && c.state == kRunning && (halt_pending_ >> n & 1)) {
          // RESUME withdraws the pending halt and the context runs on
          // (register map section 3). A context that has retired nothing for
          // a while may have left for the halt before RESUME was taken, and
          // is READY either way. A leave found within kResumeLeave cycles is
          // the halt leave of the cycle of RESUME, taken as a yield.
          halt_pending_ &= ~(1u << n);
          resumed_ |= 1u << n;
          if (now_ - c.retired_at >= kFaultSettle) {
            make_ready(n);
            if (running_ == n) running_ = -1;
          } else {
            halt_resumed_ |= 1u << n;
            halt_resumed_at_[n] = now_;
          }
        }
        if ((value & 8) && c.state == kHalted) {
          make_ready(n);
          resumed_ |= 1u << n;
          step_pending_ |= 1u << n;
        }
        break;
      case kCtxPc: c.start_pc = value; break;
      case kCtxSp: c.start_sp = value; break;
      case kCtxGroup:
        c.group = value & 31;
        rank_changed(c.group);
        break;
      case kCtxWake: c.wake = value & 0xffff; break;
      default: break;
    }
    return;
  }

  // breakpoints
  if (offset < kGrpBase) {
    const int k = (offset - kBpBase) / 0x10;
    if (offset & 4) bp_ctrl_[k] = value & 0x73;
    else bp_pc_[k] = value;
    return;
  }

  // groups
  if (offset < kTmrBase) {
    const int n = (offset - kGrpBase) / 0x20;
    Group &g = grp_[n];
    switch ((offset - kGrpBase) % 0x20) {
      case kGrpDeadline: g.rel_deadline = value; break;
      case kGrpSched:
        g.period = value & 7;
        g.priority = (value >> 4) & 7;
        rank_changed(n);
        break;
      case kGrpCmd:
        rank_changed(n);
        if (value & 1) {
          g.armed = true;
          g.deadline = now_ + g.rel_deadline;
          g.deadline_known = false;
        } else if (value & 2) {
          g.armed = false;
        }
        if (value & 4) expected_aborts_.push_back(n);
        break;
      default: break;
    }
    return;
  }

  // timers: every control write reloads the count
  if (offset < 0x900) {
    const int k = ((offset - kTmrBase) / 0x10) & 3;
    const uint32_t reg = offset & 0xf;
    if (reg == 0) {
      cfg_regs_[(offset >> 2) & 1023] = value & 0x1f03;
      const uint32_t period = timer_period(k);
      timer_due_[k] = now_ + period;
    }
    if (reg == 4) cfg_regs_[(offset >> 2) & 1023] = value;
  }
}

uint32_t Model::timer_period(int k) const {
  const uint32_t period = cfg_regs_[((kTmrBase + 0x10 * k + 4) >> 2) & 1023];
  return period ? period : 1;
}

// Expiries up to now post TIMERk to the timer's group, pending two cycles
// after the expiry
void Model::timer_due(uint32_t now) {
  for (int k = 0; k < 4; ++k) {
    uint32_t &ctrl = cfg_regs_[((kTmrBase + 0x10 * k) >> 2) & 1023];
    while ((ctrl & 1) && static_cast<int32_t>(now - timer_due_[k]) >= 0) {
      timer_posts_.push_back({timer_due_[k] + 2, (ctrl >> 8) & 31, static_cast<uint32_t>(k)});
      if (ctrl & 2) {
        timer_due_[k] += timer_period(k);
      } else {
        ctrl &= ~1u;
      }
    }
  }
  std::vector<std::array<uint32_t, 3>> later;
  for (const auto &post : timer_posts_) {
    if (static_cast<int32_t>(now - post[0]) >= 0) {
      post_group(static_cast<int>(post[1]), kEvTimer0 + static_cast<int>(post[2]));
    } else {
      later.push_back(post);
    }
  }
  timer_posts_.swap(later);
}

}  // namespace ak
