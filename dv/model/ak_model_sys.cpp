// =============================================================================
// ak_model_sys.cpp : memories, retire checking and pick order
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "ak_model.h"

namespace ak {

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// =============================================================================
// Life cycle
// =============================================================================

Model::Model() : itcm_(kItcmBytes, 0), dtcm_(kDtcmBytes, 0) { reset(); }

void Model::reset() {
  for (Context &c : ctx_) {
    Context fresh;
    for (int r = 0; r < 32; ++r) fresh.x[r] = c.x[r];
    c = fresh;
  }
  for (Group &g : grp_) g = Group();
  for (Bank &bk : banks_) {
    bk.owner = Owner();
    bk.home = Owner();
    bk.queue.clear();
  }
  jobs_.clear();
  ticket_next_.fill(0);
  expected_aborts_.clear();
  deferred_.clear();
  halted_idle_ = 0;
  running_ = -1;
  resumed_ = 0;
  parked_ = 0;
  aborting_ = 0;
  resource_wait_ = 0;
  div_pending_.fill(false);
  last_yield_ = false;
  last_stop_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  killed_banks_.fill(0);
  killed_at_.fill(0);
  abort_cause_.fill(0);

  // capture history and the owners shown, which ak_mem returns to FREE
  ctl_store_ = false;
  ctl_release_ = false;
  capture_log_.clear();
  replay_posts_.clear();
  capture_replay_ = false;
  late_held_.fill(LateHeld());
  foreign_seen_ = false;
  foreign_at_ = 0;
  seen_owner_.fill(Owner());
  seen_edge_.fill(0);
  reset_registers();
}

void Model::set_option(const std::string &name, int value) {
  if (name == "check_pick") check_pick_ = value;
  else if (name == "units_built") units_built_ = static_cast<uint32_t>(value);
  else if (name == "reg_error_from") reg_error_from_ = static_cast<uint32_t>(value);
  else mismatch("unknown option " + name);
}

bool Model::mismatch(const std::string &text) {
  if (error_.empty()) error_ = text;
  else error_ += "; " + text;
  return true;
}

// =============================================================================
// Memories
// =============================================================================

void Model::write_byte(uint32_t addr, uint8_t value) {
  if (addr < kItcmBase + kItcmBytes) {
    itcm_[addr - kItcmBase] = value;
  } else if (addr >= kDtcmBase && addr < kDtcmBase + kDtcmBytes) {
    dtcm_[addr - kDtcmBase] = value;
  } else if (addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes) {
    const uint32_t offset = addr - kBankBase;
    uint32_t &word = banks_[offset / kBankBytes].word[(offset % kBankBytes) / 4];
    const int shift = 8 * (addr & 3);
    word = (word & ~(0xffu << shift)) | static_cast<uint32_t>(value) << shift;
    uint8_t &mark = unknown_[offset / 4];
    if (mark) unknown_count_--;
    mark = 0;
  }
}

bool Model::word_known(uint32_t addr) const {
  if (addr < kBankBase || addr >= kBankBase + kBanks * kBankBytes) return true;
  return !unknown_[(addr - kBankBase) / 4];
}

// A bank that an outstanding job names may be read before or after the job
// writes it (interface section 9), so such a load takes the seen value
bool Model::bank_load_volatile(uint32_t addr) const {
  if (!word_known(addr)) return true;
  const int bank = static_cast<int>((addr - kBankBase) / kBankBytes);
  for (const Job &job : jobs_) {
    for (int d = 0; d < kDescs; ++d) {
      if ((job.desc_mask >> d & 1) && slot_has_port(job.unit, d) && static_cast<int>(job.desc[d][1] >> 20 & 0xf) == bank) {
        return true;
      }
    }
  }
  return false;
}

void Model::write_word(uint32_t addr, uint32_t value) {
  for (int i = 0; i < 4; ++i) write_byte((addr & ~3u) + i, static_cast<uint8_t>(value >> (8 * i)));
}

uint32_t Model::read_word(uint32_t addr) const {
  addr &= ~3u;
  const uint8_t *bytes = nullptr;
  if (addr < kItcmBase + kItcmBytes) {
    bytes = &itcm_[addr - kItcmBase];
  } else if (addr >= kDtcmBase && addr < kDtcmBase + kDtcmBytes) {
    bytes = &dtcm_[addr - kDtcmBase];
  } else if (addr >= kBankBase && addr < kBankBase + kBanks * kBankBytes) {
    const uint32_t offset = addr - kBankBase;
    return banks_[offset / kBankBytes].word[(offset % kBankBytes) / 4];
  } else {
    return 0;
  }
  return bytes[0] | bytes[1] << 8 | bytes[2] << 16 | static_cast<uint32_t>(bytes[3]) << 24;
}

uint16_t Model::fetch_half(uint32_t addr) const {
  return static_cast<uint16_t>(itcm_[addr] | itcm_[addr + 1] << 8);
}

// =============================================================================
// Contexts
// =============================================================================

void Model::start_context(int ctx) {
  Context &c = ctx_[ctx];
  if (c.state != kIdle && c.state != kHalted) return;
  c.pc = c.start_pc;
  for (int r = 0; r < 32; ++r) c.x[r] = 0;
  c.x[2] = c.start_sp;
  c.loop[0] = Loop();
  c.loop[1] = Loop();
  for (auto &d : c.desc) d[0] = d[1] = 0;
  for (auto &p : c.param) p = 0;
  for (auto &sl : c.slot) sl = Slot();
  for (auto &sl : c.slot_before) sl = Slot();
  c.pending = 0;
  c.instret = 0;
  make_ready(ctx);
}

// Pick order: earliest armed deadline, lower period class, higher priority,
// lower context number
bool Model::ranks_before(int a, int b) const {
  const Group &ga = grp_[ctx_[a].group];
  const Group &gb = grp_[ctx_[b].group];
  if (ga.armed != gb.armed) return ga.armed;
  if (ga.armed) {
    const int32_t diff = static_cast<int32_t>(ga.deadline - gb.deadline);
    if (diff != 0) return diff < 0;
  }
  if (ga.period != gb.period) return ga.period < gb.period;
  if (ga.priority != gb.priority) return ga.priority > gb.priority;
  return a < b;
}

void Model::make_ready(int ctx) {
  ctx_[ctx].state = kReady;
  ctx_[ctx].ready_since = now_;
}

// A context that stops retiring without a yield must have met an
// instruction that waits, retries or faults.
bool Model::leave_is_legal(int ctx, std::string &why) {
  Context &c = ctx_[ctx];
  if (parked_ >> ctx & 1) return true;
  if (halt_resumed_ >> ctx & 1) {
    halt_resumed_ &= ~(1u << ctx);
    if (now_ - halt_resumed_at_[ctx] <= kResumeLeave) return true;
  }
  if (halt_pending_ >> ctx & 1) {
    halt_pending_ &= ~(1u << ctx);
    c.state = kHalted;
    irq_status_ |= kIrqDebug;
    return true;
  }
  if (last_yield_ || last_stop_) return true;
  if (c.state == kHalted || c.state == kWaiting || c.state == kIdle) return true;
  if (breakpoint_hit(ctx)) {
    c.state = kHalted;
    irq_status_ |= kIrqDebug;
    return true;
  }
  Step step = execute_fault_view(ctx);
  // A context waiting for a resource (queue, ticket, divider, hand-over) can
  // retry unseen any number of times, so it stays WAITING until it retires
  // and is left out of the pick checks.
  if (step.kind == Step::kRetry) {
    c.state = kWaiting;
    c.wait_mask = step.wait_mask;
    c.wait_units = step.wait_units;
    return true;
  }
  if (step.kind == Step::kFaulted) {
    apply_fault(ctx, step);
    return true;
  }
  if (step.may_retry) {
    if (step.resource) {
      c.state = kWaiting;
      c.wait_mask = 0;
      c.wait_units = 0;
    } else {
      make_ready(ctx);
    }
    return true;
  }
  why = "context " + std::to_string(ctx) + " left the controller at pc " + hex32(c.pc) +
        " without a yield, wait, retry, fault or halt";
  return false;
}

// =============================================================================
// Retire checking
// =============================================================================

int Model::retire(int ctx, const Retire &seen) {
  error_.clear();
  report_deferred();
  if (ctx < 0 || ctx >= kContexts) {
    mismatch("context " + std::to_string(ctx) + " out of range");
    return 1;
  }
  Context &c = ctx_[ctx];

  // a divide comes back through its own write-back slot, possibly after
  // younger instructions of its context and while another context runs
  if (div_pending_[ctx] && seen.pc == div_record_[ctx].pc) {
    div_pending_[ctx] = false;
    compare(ctx, div_record_[ctx], seen);
    return error_.empty() ? 0 : 1;
  }

  // context switch
  if (running_ != ctx) {
    if (running_ >= 0) {
      std::string why;
      if (!leave_is_legal(running_, why)) {
        defer(running_, Deferred::kLeave, why);
        ctx_[running_].state = kHalted;
      }
      if (check_pick_ && last_yield_ && ctx_[running_].state != kHalted && !(parked_ >> running_ & 1) &&
          !ranks_before(ctx, running_)) {
        mismatch("context " + std::to_string(ctx) + " picked after a yield of context " + std::to_string(running_) +
                 ", which ranks first");
      }
      if (ctx_[running_].state == kRunning) make_ready(running_);
    }
    if (c.state == kIdle) mismatch("context " + std::to_string(ctx) + " retired while IDLE");
    if (c.state == kHalted && (halted_idle_ >> ctx & 1) && now_ - halted_at_[ctx] <= kHaltPicked) {
      halt_pending_ |= 1u << ctx;
    } else if (c.state == kHalted && (step_unsure_ >> ctx & 1)) {
      take_unsure_step(ctx);
    } else if (c.state == kHalted) {
      defer(ctx, Deferred::kRun, "context " + std::to_string(ctx) + " retired while HALTED");
    }
    running_ = ctx;
  } else if (last_yield_ && check_pick_) {
    // the yielding context kept the controller, so no READY context that
    // has been ready for a while may rank ahead of it
    for (int k = 0; k < kContexts; ++k) {
      const Context &other = ctx_[k];
      if (k == ctx || other.state != kReady || (parked_ >> k & 1)) continue;
      if (now_ - other.ready_since < kPickSlack) continue;
      if (now_ - grp_[other.group].changed_at < kPickSlack || now_ - grp_[c.group].changed_at < kPickSlack) continue;
      if (ranks_before(k, ctx)) {
        mismatch("context " + std::to_string(ctx) + " kept the controller at a yield although READY context " +
                 std::to_string(k) + " ranks first");
        break;
      }
    }
  } else if (last_stop_) {
    mismatch("context " + std::to_string(ctx) + " retired after aborting its own group");
  } else if (c.state == kHalted && (step_unsure_ >> ctx & 1)) {
    take_unsure_step(ctx);
  } else if (c.state == kHalted) {
    defer(ctx, Deferred::kRun, "context " + std::to_string(ctx) + " retired while HALTED");
  }
  if (breakpoint_hit(ctx) && !(resumed_ >> ctx & 1)) {
    mismatch("context " + std::to_string(ctx) + " retired pc " + hex32(c.pc) + " at an enabled breakpoint");
  }
  resumed_ &= ~(1u << ctx);
  halted_idle_ &= ~(1u << ctx);
  halt_resumed_ &= ~(1u << ctx);
  c.state = kRunning;
  c.retired_at = now_;
  last_yield_ = false;
  last_stop_ = false;

  // instruction
  Step probe = execute(ctx, false, &seen);
  if (probe.kind != Step::kRetired) {
    if (probe.kind == Step::kFaulted) {
      mismatch("pc " + hex32(c.pc) + " retired, model faults with cause " + std::to_string(probe.fault) +
               " value " + hex32(probe.fault_value));
    } else {
      mismatch("pc " + hex32(c.pc) + " retired, model waits and retries it");
    }
    // follow the RTL so later records still line up
    c.pc = seen.pc + (((seen.insn & 3) == 3) ? 4 : 2);
    if (seen.rd_we && seen.rd) c.x[seen.rd] = seen.rd_value;
    c.instret++;
    return 1;
  }
  if (probe.is_divide && probe.rec.pc != seen.pc && !div_pending_[ctx]) {
    const Step divide = execute(ctx, true, nullptr);
    div_pending_[ctx] = true;
    div_record_[ctx] = divide.rec;
    probe = execute(ctx, false, &seen);
    if (probe.kind != Step::kRetired) {
      mismatch("pc " + hex32(c.pc) + " retired after a divide, model does not retire it");
      return 1;
    }
  }
  Step step = execute(ctx, true, &seen);
  compare(ctx, step.rec, seen);

  last_yield_ = step.yield;
  last_stop_ = step.stop;
  if (step.stop) c.state = kWaiting;
  if (step_pending_ >> ctx & 1) {
    step_pending_ &= ~(1u << ctx);
    c.state = kHalted;
    irq_status_ |= kIrqDebug;
    running_ = -1;
  }
  return error_.empty() ? 0 : 1;
}

// A HALT with STEP that the model applied to a running context may have
// been taken by the scheduler in or after the cycle of the context's leave,
// whose record comes later, and then steps the context once more
void Model::take_unsure_step(int ctx) {
  step_unsure_ &= ~(1u << ctx);
  step_pending_ |= 1u << ctx;
  resumed_ |= 1u << ctx;
}

void Model::compare(int ctx, const Retire &exp, const Retire &seen) {
  char text[320];
  if (exp.pc != seen.pc || exp.insn != seen.insn) {
    std::snprintf(text, sizeof text, "ctx %d: expected pc %08x insn %08x, seen pc %08x insn %08x", ctx, exp.pc,
                  exp.insn, seen.pc, seen.insn);
    mismatch(text);
  } else {
    if (exp.rd_we != seen.rd_we || (exp.rd_we && (exp.rd != seen.rd || exp.rd_value != seen.rd_value))) {
      std::snprintf(text, sizeof text, "ctx %d pc %08x: expected write %s x%d %08x, seen %s x%d %08x", ctx, exp.pc,
                    exp.rd_we ? "on" : "off", exp.rd, exp.rd_value, seen.rd_we ? "on" : "off", seen.rd,
                    seen.rd_value);
      mismatch(text);
    }
    if (exp.mem_we != seen.mem_we ||
        (exp.mem_we && (((exp.mem_addr ^ seen.mem_addr) & 0xfffff) != 0 || exp.mem_strobe != seen.mem_strobe ||
                        exp.mem_wdata != seen.mem_wdata))) {
      std::snprintf(text, sizeof text,
                    "ctx %d pc %08x: expected store %s %05x strobe %x data %08x, seen %s %05x strobe %x data %08x",
                    ctx, exp.pc, exp.mem_we ? "on" : "off", exp.mem_addr, exp.mem_strobe, exp.mem_wdata,
                    seen.mem_we ? "on" : "off", seen.mem_addr, seen.mem_strobe, seen.mem_wdata);
      mismatch(text);
    }
  }
}

// =============================================================================
// Leaves and records that a CTX_CTRL write may still explain
// =============================================================================

void Model::defer(int ctx, Deferred::Kind kind, const std::string &text) {
  Deferred d;
  d.ctx = ctx;
  d.kind = kind;
  d.time = now_;
  d.text = text;
  deferred_.push_back(d);
}

bool Model::explain(int ctx, Deferred::Kind kind) {
  const auto it = std::find_if(deferred_.begin(), deferred_.end(),
                               [&](const Deferred &d) { return d.ctx == ctx && d.kind == kind; });
  if (it == deferred_.end()) return false;
  deferred_.erase(it);
  return true;
}

void Model::report_deferred() {
  std::vector<Deferred> kept;
  for (const Deferred &d : deferred_) {
    if (now_ - d.time > kCtrlLag) mismatch(d.text);
    else kept.push_back(d);
  }
  deferred_.swap(kept);
}

bool Model::breakpoint_hit(int ctx) const {
  for (int k = 0; k < 4; ++k) {
    const uint32_t ctrl = bp_ctrl_[k];
    if (!(ctrl & 1) || bp_pc_[k] != ctx_[ctx].pc) continue;
    if ((ctrl & 2) && static_cast<int>((ctrl >> 4) & 7) != ctx) continue;
    return true;
  }
  return false;
}

}  // namespace ak
