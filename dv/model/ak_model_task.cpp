// =============================================================================
// ak_model_task.cpp : custom instructions, tickets, events and abort
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>

#include "ak_model.h"

namespace ak {

namespace {

uint32_t field(uint32_t value, int hi, int lo) { return (value >> lo) & ((1u << (hi - lo + 1)) - 1); }

}  // namespace

// =============================================================================
// Task, ownership and result instructions (custom-0)
// =============================================================================

bool Model::custom_task(int ctx, uint32_t insn, Step &s, bool &write_rd, uint32_t &rd_value, Effects &effects) {
  Context &c = ctx_[ctx];
  const int funct3 = field(insn, 14, 12);
  const uint32_t funct7 = field(insn, 31, 25);
  const int rs1 = field(insn, 19, 15);
  const int rs2 = field(insn, 24, 20);
  const uint32_t a = rs1 ? c.x[rs1] : 0;
  const uint32_t b = rs2 ? c.x[rs2] : 0;

  auto fault = [&](int cause, uint32_t value) {
    s.kind = Step::kFaulted;
    s.fault = cause;
    s.fault_value = value;
    return false;
  };

  // task control
  if (funct3 == 0) {
    switch (funct7) {
      case 0:
        s.yield = true;
        return true;

      case 1: {
        // RETRY (bit 15) is pending most of the time in the scheduler and is
        // not modelled, so its bit is taken from the record when asked for
        const uint32_t mask = a & 0xffff;
        const uint32_t retry = (seen_ && (mask >> 15 & 1)) ? (seen_->rd_value & 0x8000) : 0;
        uint32_t taken = (c.pending & mask & 0x7fff) | retry;
        s.may_retry = true;

        // An event posted after the design's wait read its pending bits can
        // reach the model before the retire record does, so the record's set
        // is taken when every bit of it is pending here.
        const int rd = field(insn, 11, 7);
        if (seen_ && seen_->rd_we && seen_->rd == rd) {
          const uint32_t rtl = seen_->rd_value;
          if (rtl != 0 && (rtl & ~mask) == 0 && (rtl & 0x7fff & ~c.pending) == 0) taken = rtl;
        }
        if (!taken) {
          s.kind = Step::kRetry;
          s.wait_mask = mask;
          return false;
        }
        write_rd = true;
        rd_value = taken;
        effects.push_back([this, ctx, taken] { take_events(ctx, taken); });
        return true;
      }

      case 2: {
        const uint32_t units = a & 0x3f;
        s.may_retry = true;
        for (int u = 0; u < kUnits; ++u) {
          if ((units >> u & 1) && c.outstanding[u] > 0) {
            s.kind = Step::kRetry;
            s.wait_units = units;
            return false;
          }
        }
        return true;
      }

      case 3: {
        const int target = a & 7;
        effects.push_back([this, target] { post_context(target, kEvSw); });
        return true;
      }

      case 4: {
        const int g = c.group;
        effects.push_back([this, g] {
          Group &grp = grp_[g];
          if (grp.armed) {
            const int32_t slack = static_cast<int32_t>(grp.deadline - now_);
            if (!grp.deadline_known || now_ - grp.deadline_at <= kRearmNear) grp.slack_known = false;
            grp.min_slack = std::min(grp.min_slack, slack);
            grp.done_seen = true;
            grp.done_at = now_;
            grp.armed = false;
            rank_changed(g);
          }
        });
        return true;
      }

      case 5: {
        const int g = c.group;
        effects.push_back([this, g, a] {
          grp_[g].armed = true;
          rank_changed(g);
          grp_[g].deadline = now_ + a;
          grp_[g].deadline_known = true;
          grp_[g].deadline_at = now_;
        });
        return true;
      }

      case 6: {
        const int target = a & 31;
        if (target == c.group) s.stop = true;
        effects.push_back([this, target] { expected_aborts_.push_back(target); });
        return true;
      }

      default:
        return fault(kFaultIllegal, s.rec.insn);
    }
  }

  // ownership operations
  if (funct3 == 1) {
    if (funct7 > 2) return fault(kFaultIllegal, s.rec.insn);
    const int bank = a & 15;
    const Owner mine{kOwnGroup, c.group};
    const Owner final_owner = owner_before_kill(c.group, bank);
    s.may_retry = true;
    s.resource = true;
    if (funct7 == kOpClaim && final_owner.kind != kOwnFree) return fault(kFaultBankOwner, bank);
    if (funct7 != kOpClaim && final_owner != mine) return fault(kFaultBankOwner, bank);

    Ticket ticket;
    ticket.op = funct7;
    ticket.group = c.group;
    ticket.target = (funct7 == kOpGive) ? (b & 31) : c.group;
    ticket.target_epoch = epoch_before_kill(ticket.target, c.group);
    effects.push_back([this, bank, ticket] {
      push_ticket(bank, ticket);
      ctl_release_ = ticket.op == kOpRelease && banks_[bank].queue.size() == 1;
      serve_bank(bank);
      ctl_release_ = false;

      // Later records of the killed group were checked in EX against the
      // owners that this operation left, so the group's view follows it.
      if (aborting_ >> ticket.group & 1) {
        if (ticket.op == kOpClaim) killed_banks_[ticket.group] |= 1u << bank;
        else killed_banks_[ticket.group] &= ~(1u << bank);
      }
    });
    return true;
  }

  // result slot read
  if (funct3 == 2) {
    const bool clear = funct7 >> 4 & 1;
    const int word = funct7 >> 2 & 3;
    const int slot = funct7 & 3;
    if ((funct7 >> 5) || word == 3) return fault(kFaultIllegal, s.rec.insn);
    write_rd = true;
    const Slot &now = c.slot[slot];
    rd_value = word == 0 ? now.status : now.result[word - 1];

    // A completion written a few cycles before the record may have missed
    // the design's read, which then saw the slot as it was before it.
    const Slot &before = c.slot_before[slot];
    const uint32_t old_value = word == 0 ? before.status : before.result[word - 1];
    const bool recent = now_ - c.slot_time[slot] <= kSlotWindow;
    if (seen_ && recent && seen_->rd_we && seen_->rd_value == old_value && seen_->rd_value != rd_value) {
      rd_value = old_value;
      return true;
    }
    if (clear) effects.push_back([&c, slot] { c.slot[slot].status &= ~(1u << 31); });
    return true;
  }

  return fault(kFaultIllegal, s.rec.insn);
}

// =============================================================================
// Job issue (custom-3)
// =============================================================================

// Descriptor slots that have a stream port; an issue that names any other
// slot is an illegal instruction
bool Model::slot_has_port(int unit, int slot) const {
  switch (unit) {
    case 0: case 1: case 2: return slot <= 2;
    case 3: return slot <= 1;
    case 4: return slot <= 2;
    default: return slot == 0;
  }
}

bool Model::custom_issue(int ctx, uint32_t insn, Step &s, Effects &effects) {
  Context &c = ctx_[ctx];
  const int unit = field(insn, 14, 12);
  const int op = field(insn, 31, 25);
  const int rd = field(insn, 11, 7);
  const int rs1 = field(insn, 19, 15);
  const int rs2 = field(insn, 24, 20);

  auto fault = [&](int cause, uint32_t value) {
    s.kind = Step::kFaulted;
    s.fault = cause;
    s.fault_value = value;
    return false;
  };

  // The slot and mask fields use their low bits only, and the upper bits
  // count as an encoding the table does not define.
  if (rs2 != 0 || (rd >> 2) != 0 || (rs1 >> 4) != 0) return fault(kFaultIllegal, s.rec.insn);
  if (unit >= kUnits || !(units_built_ >> unit & 1)) return fault(kFaultIllegal, s.rec.insn);

  const unsigned mask = rs1 & 15;
  for (int d = 0; d < kDescs; ++d) {
    if ((mask >> d & 1) && !slot_has_port(unit, d)) return fault(kFaultIllegal, s.rec.insn);
  }
  const Owner mine{kOwnGroup, c.group};
  unsigned seen_banks = 0;
  for (int d = 0; d < kDescs; ++d) {
    if (!(mask >> d & 1)) continue;
    const int bank = field(c.desc[d][1], 23, 20);
    if (seen_banks >> bank & 1) return fault(kFaultBankTwice, bank);
    seen_banks |= 1u << bank;
  }
  for (int d = 0; d < kDescs; ++d) {
    if (!(mask >> d & 1)) continue;
    const int bank = field(c.desc[d][1], 23, 20);
    if (owner_before_kill(c.group, bank) != mine) return fault(kFaultBankOwner, bank);
  }
  s.may_retry = true;
  s.resource = true;

  Job job;
  job.unit = unit;
  job.op = op;
  job.ctx = ctx;
  job.group = c.group;
  job.epoch = epoch_before_kill(c.group, c.group);
  job.slot = rd & 3;
  job.desc_mask = mask;
  for (int d = 0; d < kDescs; ++d) {
    job.desc[d][0] = c.desc[d][0];
    job.desc[d][1] = c.desc[d][1];
  }
  for (int p = 0; p < kParams; ++p) job.param[p] = c.param[p];

  effects.push_back([this, job, &c]() mutable {
    job.id = next_job_id_++;
    if (aborting_ >> job.group & 1) {
      drop_issued_job(job);
      return;
    }
    for (int d = 0; d < kDescs; ++d) {
      if (!(job.desc_mask >> d & 1)) continue;
      Ticket ticket;
      ticket.is_job = true;
      ticket.job_id = job.id;
      ticket.group = job.group;
      push_ticket(field(job.desc[d][1], 23, 20), ticket);
      serve_bank(field(job.desc[d][1], 23, 20));
    }
    c.outstanding[job.unit]++;
    jobs_.push_back(job);
  });
  return true;
}

// =============================================================================
// Tickets and ownership
// =============================================================================

// Owner once every ticketed operation of the bank has been served. A claim
// or give toward a group whose epoch has moved since the issue returns the
// bank to its home instead.
Owner Model::owner_final(int bank) const {
  if (killed_view_ >= 0 && (killed_banks_[killed_view_] >> bank & 1)) return Owner{kOwnGroup, killed_view_};
  const Bank &bk = banks_[bank];
  Owner owner = bk.owner;
  for (const Ticket &t : bk.queue) {
    if (t.is_job || t.dropped) continue;
    owner = op_result(bank, t);
  }
  return owner;
}

// Records of a killed group that arrive during its sequence belong to
// instructions that made their EX checks before t0, against the owners and
// epochs of that time (interface section 8).
Owner Model::owner_before_kill(int group, int bank) const {
  if ((aborting_ >> group & 1) && (killed_banks_[group] >> bank & 1)) return Owner{kOwnGroup, group};
  return owner_final(bank);
}

int Model::epoch_before_kill(int target, int group) const {
  const int epoch = grp_[target].epoch;
  if (!(aborting_ >> group & 1) || !(aborting_ >> target & 1)) return epoch;
  if (static_cast<int32_t>(killed_at_[target] - killed_at_[group]) < 0) return epoch;
  return (epoch + 15) & 15;
}

// The job of an issue past EX at t0 reached its queue before the kill and
// was dropped by the sequence, so it is taken as a killed job. Its banks are
// home already and it takes no ticket here.
void Model::drop_issued_job(const Job &job) {
  jobs_.push_back(job);
  note_killed_jobs(1u << job.group);
  jobs_.erase(std::remove_if(jobs_.begin(), jobs_.end(), [&](const Job &j) { return j.id == job.id; }), jobs_.end());
}

void Model::push_ticket(int bank, const Ticket &ticket) {
  banks_[bank].queue.push_back(ticket);
  ticket_next_[bank] = (ticket_next_[bank] + 1) & 7;
}

Owner Model::op_result(int bank, const Ticket &t) const {
  const Bank &bk = banks_[bank];
  if (t.op == kOpRelease) return bk.home;
  if (grp_[t.target].epoch != t.target_epoch) return bk.home;
  return Owner{kOwnGroup, t.target};
}

void Model::serve_bank(int bank) {
  Bank &bk = banks_[bank];
  while (!bk.queue.empty()) {
    const Ticket t = bk.queue.front();
    if (t.is_job && !t.dropped) break;
    bk.queue.pop_front();
    if (t.dropped) continue;
    const Owner next = op_result(bank, t);
    bk.owner = next;
    if (next.kind == kOwnGroup) post_group(next.id, kEvBank);
    if (bk.home.kind == kOwnChan) {
      capture_foreign();
      capture_update(bk.home.id);
    }
  }
}

void Model::serve_banks() {
  for (int bank = 0; bank < kBanks; ++bank) serve_bank(bank);
}

// =============================================================================
// Events
// =============================================================================

// A wait clears the events it takes. An event posted again onto a pending
// bit within the last few cycles may have come after the design's wait read
// its events, so that bit stays pending; a later wait may then take it or not.
void Model::take_events(int ctx, uint32_t taken) {
  Context &c = ctx_[ctx];
  uint32_t keep = 0;
  for (int ev = 0; ev < 16; ++ev) {
    if ((taken >> ev & 1) && (c.repost_mask >> ev & 1) && now_ - c.repost_at[ev] <= kSlotWindow) keep |= 1u << ev;
  }
  c.pending &= ~(taken & ~keep);
  c.repost_mask &= ~taken;
}

void Model::post_context(int ctx, int ev) {
  Context &c = ctx_[ctx];
  if (c.pending >> ev & 1) {
    c.repost_mask |= 1u << ev;
    c.repost_at[ev] = now_;
  }
  c.pending |= 1u << ev;
  if (c.state == kWaiting && (c.pending & c.wait_mask)) make_ready(ctx);
}

void Model::post_group(int group, int ev) {
  if (ev == kEvDetect0 || ev == kEvDetect1) {
    grp_[group].armed = true;
    rank_changed(group);
    grp_[group].deadline = now_ + grp_[group].rel_deadline;
    grp_[group].deadline_known = false;
  }
  for (int i = 0; i < kContexts; ++i) {
    if (ctx_[i].group == group) post_context(i, ev);
  }
}

// =============================================================================
// Completions
// =============================================================================

int Model::complete(int unit, int ctx, int slot, int status, uint32_t r0, uint32_t r1) {
  error_.clear();
  auto it = std::find_if(jobs_.begin(), jobs_.end(), [&](const Job &j) { return j.unit == unit && j.ctx == ctx; });
  if (it == jobs_.end()) {
    mismatch("completion of unit " + std::to_string(unit) + " for context " + std::to_string(ctx) +
             " with no outstanding job");
    return 1;
  }
  const Job job = *it;
  int verdict = 0;

  // ticket order
  for (int d = 0; d < kDescs; ++d) {
    if (!(job.desc_mask >> d & 1) || !slot_has_port(job.unit, d)) continue;
    const int bank = field(job.desc[d][1], 23, 20);
    const Bank &bk = banks_[bank];
    if (bk.queue.empty() || bk.queue.front().job_id != job.id) {
      verdict = mismatch("job " + std::to_string(job.id) + " completed before its ticket on bank " +
                         std::to_string(bank) + " was served") ? 1 : verdict;
    }
  }

  // arithmetic
  if (job.unit == 3) settle_killed_save(job, status, r0, r1);
  std::vector<std::pair<int, uint32_t>> unknown_before;
  for (int w = 0; unknown_count_ > 0 && w < kBanks * kBankWords; ++w) {
    if (unknown_[w]) unknown_before.emplace_back(w, banks_[w / kBankWords].word[w % kBankWords]);
  }
  JobResult result = run_job(job);
  for (const auto &[w, value] : unknown_before) {
    if (banks_[w / kBankWords].word[w % kBankWords] != value) {
      unknown_[w] = 0;
      unknown_count_--;
    }
  }
  if (!result.modelled) {
    result.status = status;
    result.result[0] = r0;
    result.result[1] = r1;
    if (!verdict) {
      error_ = "unit " + std::to_string(unit) + " op " + std::to_string(job.op) + " has no model";
      verdict = 2;
    }
  } else if (slot != job.slot || status != result.status || r0 != result.result[0] || r1 != result.result[1]) {
    char text[256];
    std::snprintf(text, sizeof text,
                  "completion unit %d ctx %d op %d: expected slot %d status %d results %08x %08x, "
                  "seen slot %d status %d results %08x %08x",
                  unit, ctx, job.op, job.slot, result.status, result.result[0], result.result[1], slot, status, r0,
                  r1);
    mismatch(text);
    verdict = 1;
  }

  // slot, count and event
  Context &c = ctx_[ctx];
  Slot &target = c.slot[job.slot];
  c.slot_before[job.slot] = target;
  c.slot_time[job.slot] = now_;
  target.status = (1u << 31) | static_cast<uint32_t>(result.status) << 4 | static_cast<uint32_t>(unit);
  target.result[0] = result.result[0];
  target.result[1] = result.result[1];
  if (c.outstanding[unit] > 0) c.outstanding[unit]--;
  post_context(ctx, kEvJob);
  if (unit == 5) post_context(ctx, kEvDma);
  if (c.state == kWaiting && c.wait_units) {
    bool idle = true;
    for (int u = 0; u < kUnits; ++u) idle &= !((c.wait_units >> u & 1) && c.outstanding[u] > 0);
    if (idle) make_ready(ctx);
  }
  if (result.status == kCplBounds || result.abort_request) expected_aborts_.push_back(job.group);

  finish_job(job.id);
  return verdict;
}

void Model::finish_job(int job_id) {
  for (Bank &bk : banks_) {
    for (Ticket &t : bk.queue) {
      if (t.is_job && t.job_id == job_id) t.dropped = true;
    }
  }
  jobs_.erase(std::remove_if(jobs_.begin(), jobs_.end(), [&](const Job &j) { return j.id == job_id; }), jobs_.end());
  serve_banks();
}

// =============================================================================
// Abort
// =============================================================================

// The first cycle of the sequence: the groups' work is dropped and their
// contexts parked. Records of their older instructions still arrive after
// this, so the restart waits for abort_end.
bool Model::abort_check_cause(int group, int cause) {
  bool bad = false;
  if (cause == kCauseMiss &&
      (!grp_[group].armed || static_cast<int32_t>(now_ - grp_[group].deadline) <= 0)) {
    bad = mismatch("deadline miss of group " + std::to_string(group) + " that is not armed or not yet due");
  }
  if (cause == kCauseMiss) {
    grp_[group].misses++;
    irq_status_ |= kIrqMiss;
  }
  return bad;
}

int Model::abort_seen(int group, int cause) {
  int causes[kGroups] = {};
  causes[group] = cause;
  return abort_seen_set(1u << group, causes);
}

// One sequence takes every pending group at once. Every epoch advances
// before any bank is served, so a give between two groups of the set goes
// home rather than to a group that is itself being killed.
int Model::abort_seen_set(uint32_t groups, const int *causes) {
  error_.clear();
  int verdict = 0;
  if (!groups) verdict = mismatch("abort sequence with no group");
  for (int g = 0; g < kGroups; ++g) {
    if (!(groups >> g & 1)) continue;
    if (aborting_ >> g & 1) {
      verdict = mismatch("abort of group " + std::to_string(g) + " while its sequence runs");
      groups &= ~(1u << g);
      continue;
    }
    if (abort_check_cause(g, causes[g])) verdict = 1;
  }
  abort_start(groups, causes);
  return verdict;
}

// The restart cycle: the cause is checked now, because the abort instruction
// or the instructions older than a fault have retired by then
int Model::abort_end(int group) {
  error_.clear();
  int verdict = 0;
  const int cause = abort_cause_[group];
  auto it = std::find(expected_aborts_.begin(), expected_aborts_.end(), group);
  if (it != expected_aborts_.end()) {
    expected_aborts_.erase(std::remove(expected_aborts_.begin(), expected_aborts_.end(), group),
                           expected_aborts_.end());
  } else if (cause == kCauseFault) {
    bool found = false;
    for (int k = 0; k < kContexts && !found; ++k) {
      if (ctx_[k].group != group || ctx_[k].state == kIdle) continue;
      Step step = execute_fault_view(k);
      if (step.kind == Step::kFaulted && step.fault != kFaultEbreak) {
        apply_fault(k, step);
        found = true;
      }
    }
    expected_aborts_.erase(std::remove(expected_aborts_.begin(), expected_aborts_.end(), group),
                           expected_aborts_.end());
    if (!found) verdict = mismatch("abort of group " + std::to_string(group) + " for a fault the model does not see");
  } else if (cause == kCauseSw) {
    verdict = mismatch("abort of group " + std::to_string(group) + " by software with no abort request retired");
  }
  abort_restart(group);
  return verdict;
}

void Model::abort_group(int group, int cause) {
  int causes[kGroups] = {};
  causes[group] = cause;
  abort_start(1u << group, causes);
  abort_restart(group);
}

void Model::abort_start(uint32_t groups, const int *causes) {
  auto in_set = [groups](int g) { return (groups >> g & 1) != 0; };
  for (int g = 0; g < kGroups; ++g) {
    if (!in_set(g)) continue;
    Group &grp = grp_[g];
    grp.armed = false;
    rank_changed(g);
    grp.epoch = (grp.epoch + 1) & 15;
    abort_cause_[g] = causes[g];
    parked_ |= group_contexts(g);
    aborting_ |= 1u << g;
    killed_at_[g] = now_;
    killed_banks_[g] = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (banks_[b].owner == Owner{kOwnGroup, g}) killed_banks_[g] |= 1u << b;
    }
    for (int c = 0; c < kChannels; ++c) {
      if (chan_[c].group == g && late_held_[c].valid && late_held_[c].at == now_) capture_unapply_late_held(c);
    }
    for (Channel &ch : chan_) {
      if (ch.group == g && (ch.state == kChanHanding || ch.state == kChanTriggered)) {
        capture_foreign();
        ch.abort_wait = true;
      }
    }
  }

  // jobs
  note_killed_jobs(groups);
  for (const Job &job : jobs_) {
    if (!in_set(job.group)) continue;
    for (Bank &bk : banks_) {
      for (Ticket &t : bk.queue) {
        if (t.is_job && t.job_id == job.id) t.dropped = true;
      }
    }
  }
  jobs_.erase(std::remove_if(jobs_.begin(), jobs_.end(), [&](const Job &j) { return in_set(j.group); }),
              jobs_.end());

  // banks: operations left in the queues are served by the epoch rule of
  // op_result, so only the banks the groups hold now go home here
  serve_banks();
  for (Bank &bk : banks_) {
    if (bk.owner.kind == kOwnGroup && in_set(bk.owner.id)) bk.owner = bk.home;
  }
}

// A killed job writes nothing in the model, but the design may have written
// any part of it. Every word that the whole job would have changed is
// therefore unknown until it is written again. A DMA move into a bank counts
// as such a job, because the beats that arrived before the kill are written
// (ak_dma.rst 6). A Viterbi save stopped by the kill leaves its state area as
// it was, without a marker, or complete, which the next job that restores it
// tells apart.
void Model::note_killed_jobs(uint32_t groups) {
  bool any = false;
  for (const Job &job : jobs_) any |= (groups >> job.group & 1) != 0;
  if (!any) return;

  Model whole = *this;
  for (const Job &job : jobs_) {
    if (!(groups >> job.group & 1)) continue;
    const JobResult result = whole.run_job(job);
    const bool saves = job.unit == 3 && job.desc_mask == 0x3 && !(job.param[0] >> 17 & 1);
    if (!saves || result.status != kCplDone) continue;
    KilledSave save;
    save.bank = field(job.desc[1][1], 23, 20);
    save.offset = static_cast<int>((job.param[1] >> 16) & 0x3ff);
    const Bank &after = whole.banks_[save.bank];
    save.complete.assign(after.word + save.offset, after.word + save.offset + kVitStateWords);
    killed_saves_.erase(std::remove_if(killed_saves_.begin(), killed_saves_.end(),
                                       [&](const KilledSave &k) {
                                         return k.bank == save.bank && k.offset == save.offset;
                                       }),
                        killed_saves_.end());
    killed_saves_.push_back(save);
    for (int w = 0; w < kVitStateWords; ++w) {
      const int index = save.bank * kBankWords + save.offset + w;
      if (!unknown_[index]) unknown_count_++;
      unknown_[index] = 1;
    }
  }
  for (int b = 0; b < kBanks; ++b) {
    for (int w = 0; w < kBankWords; ++w) {
      if (whole.banks_[b].word[w] == banks_[b].word[w] || unknown_[b * kBankWords + w]) continue;
      unknown_[b * kBankWords + w] = 1;
      unknown_count_++;
    }
  }
}

// A job that restores a state area left by a killed save is run on each of
// the three areas, and the one that gives the seen completion is taken. Only
// a complete or untouched area makes its words known again.
void Model::settle_killed_save(const Job &job, int status, uint32_t r0, uint32_t r1) {
  if (job.param[0] >> 16 & 1) return;
  const int bank = field(job.desc[1][1], 23, 20);
  const int offset = static_cast<int>((job.param[1] >> 16) & 0x3ff);
  auto it = std::find_if(killed_saves_.begin(), killed_saves_.end(),
                         [&](const KilledSave &k) { return k.bank == bank && k.offset == offset; });
  if (it == killed_saves_.end()) return;

  enum { kAsBefore, kNoMarker, kComplete };
  std::array<uint32_t, kVitStateWords> area_before;
  std::copy(banks_[bank].word + offset, banks_[bank].word + offset + kVitStateWords, area_before.begin());
  auto area_of = [&](int kind) {
    std::array<uint32_t, kVitStateWords> area = area_before;
    if (kind == kNoMarker) area[0] &= 0xffffu;
    if (kind == kComplete) std::copy(it->complete.begin(), it->complete.end(), area.begin());
    return area;
  };
  int chosen = kNoMarker;
  for (int kind : {kAsBefore, kNoMarker, kComplete}) {
    Model trial = *this;
    const auto area = area_of(kind);
    std::copy(area.begin(), area.end(), trial.banks_[bank].word + offset);
    const JobResult result = trial.run_job(job);
    if (result.status == status && result.result[0] == r0 && result.result[1] == r1) {
      chosen = kind;
      break;
    }
  }
  const auto area = area_of(chosen);
  std::copy(area.begin(), area.end(), banks_[bank].word + offset);
  if (chosen != kNoMarker) {
    for (int w = 0; w < kVitStateWords; ++w) {
      uint8_t &mark = unknown_[bank * kBankWords + offset + w];
      if (mark) unknown_count_--;
      mark = 0;
    }
  }
  killed_saves_.erase(it);
}

void Model::abort_restart(int group) {
  Group &grp = grp_[group];
  if (running_ >= 0 && ctx_[running_].group == group) running_ = -1;
  parked_ &= ~group_contexts(group);
  resource_wait_ &= ~group_contexts(group);
  resumed_ &= ~group_contexts(group);
  aborting_ &= ~(1u << group);

  // contexts: the fault record is kept
  for (int i = 0; i < kContexts; ++i) {
    Context &c = ctx_[i];
    if (c.group != group || c.state == kIdle) continue;
    c.pc = c.start_pc;
    for (int r = 1; r < 32; ++r) c.x[r] = 0;
    c.x[2] = c.start_sp;
    c.pending = 0;
    c.instret = 0;
    div_pending_[i] = false;
    halt_pending_ &= ~(1u << i);
    step_pending_ &= ~(1u << i);
    step_unsure_ &= ~(1u << i);
    c.loop[0] = Loop();
    c.loop[1] = Loop();
    for (auto &d : c.desc) d[0] = d[1] = 0;
    for (auto &p : c.param) p = 0;
    for (auto &sl : c.slot) sl = Slot();
    for (auto &sl : c.slot_before) sl = Slot();
    for (auto &o : c.outstanding) o = 0;
    c.wait_mask = c.wake;
    c.wait_units = 0;
    c.state = kWaiting;
  }

  // counters and interrupt
  grp.aborts++;
  grp.aborted_at = now_;
  grp.last_cause = abort_cause_[group];
  irq_status_ |= kIrqAbort;
  capture_rearm(group);
}

// A context of another group whose ownership check in EX met the first
// cycles of an abort sequence saw the killed group as final owner. The model
// does not know that EX cycle, so a check near the sequence's first cycle is
// also tried with that view before a fault is called unexplained.
Step Model::execute_fault_view(int ctx) {
  Step step = execute(ctx, false, nullptr);
  if (step.kind == Step::kFaulted) return step;
  const uint32_t last = ctx_[ctx].retired_at;
  for (int g = 0; g < kGroups; ++g) {
    if (g == ctx_[ctx].group || !killed_banks_[g]) continue;
    const int32_t apart = static_cast<int32_t>(last - killed_at_[g]);
    if (apart < -kKilledViewSlack || apart > kKilledViewSlack) continue;
    killed_view_ = g;
    Step other = execute(ctx, false, nullptr);
    killed_view_ = -1;
    if (other.kind == Step::kFaulted && other.fault == kFaultBankOwner) return other;
  }
  return step;
}

uint32_t Model::group_contexts(int group) const {
  uint32_t mask = 0;
  for (int i = 0; i < kContexts; ++i) {
    if (ctx_[i].group == group) mask |= 1u << i;
  }
  return mask;
}

// =============================================================================
// Faults
// =============================================================================

void Model::apply_fault(int ctx, const Step &step) {
  Context &c = ctx_[ctx];
  c.fault.cause = step.fault;
  c.fault.pc = c.pc;
  c.fault.value = step.fault_value;
  if (step.fault == kFaultEbreak) {
    c.state = kHalted;
    irq_status_ |= kIrqDebug;
    return;
  }
  irq_status_ |= kIrqFault;
  c.state = kWaiting;
  c.wait_mask = 0;
  expected_aborts_.push_back(c.group);
}

}  // namespace ak
