// =============================================================================
// ak_model_run.cpp : context and job stepping for standalone runs
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

// First READY context in pick order, or -1
int Model::pick_ready() const {
  int best = -1;
  for (int k = 0; k < kContexts; ++k) {
    if (ctx_[k].state != kReady || (parked_ >> k & 1)) continue;
    if (best < 0 || ranks_before(k, best)) best = k;
  }
  return best;
}

// Completes the oldest outstanding job with the model's own result. The
// result is taken from a copy first, because a job changes the banks.
int Model::complete_next() {
  if (jobs_.empty()) return -1;
  const Job job = jobs_.front();
  Model copy = *this;
  const JobResult r = copy.run_job(job);
  if (!r.modelled) return -1;
  complete(job.unit, job.ctx, job.slot, r.status, r.result[0], r.result[1]);
  return job.unit;
}

// Completes the oldest outstanding job of one unit, and of one context when
// ctx is not -1, with the model's own result; returns its status or -1
int Model::complete_unit(int unit, int ctx) {
  const auto it = std::find_if(jobs_.begin(), jobs_.end(),
                               [&](const Job &j) { return j.unit == unit && (ctx < 0 || j.ctx == ctx); });
  if (it == jobs_.end()) return -1;
  const Job job = *it;
  Model copy = *this;
  const JobResult r = copy.run_job(job);
  if (!r.modelled) return -1;
  complete(job.unit, job.ctx, job.slot, r.status, r.result[0], r.result[1]);
  return r.status;
}

// State of a context after the step that ends its turn
void Model::leave(int ctx, const Step &step) {
  Context &c = ctx_[ctx];
  if (step.kind == Step::kFaulted) {
    apply_fault(ctx, step);
    return;
  }
  if (step.kind == Step::kRetry) {
    c.state = kWaiting;
    c.wait_mask = step.wait_mask;
    c.wait_units = step.wait_units;
    if (!step.wait_mask && !step.wait_units) resource_wait_ |= 1u << ctx;
    return;
  }
  if (step.stop) {
    c.state = kWaiting;
    return;
  }
  if (step.yield) make_ready(ctx);
}

// A context that waits for a queue slot, a ticket or a hand-over retries
// after any completion or ownership change
void Model::wake_resource_waiters() {
  for (int k = 0; k < kContexts; ++k) {
    Context &c = ctx_[k];
    if (!(resource_wait_ >> k & 1)) continue;
    resource_wait_ &= ~(1u << k);
    if (c.state == kWaiting && !(parked_ >> k & 1)) make_ready(k);
  }
}

std::vector<int> Model::take_abort_requests() {
  std::vector<int> groups;
  for (int g : expected_aborts_) {
    if (std::find(groups.begin(), groups.end(), g) == groups.end()) groups.push_back(g);
  }
  expected_aborts_.clear();
  return groups;
}

// A group whose armed deadline has passed, or -1
int Model::deadline_missed() const {
  for (int g = 0; g < kGroups; ++g) {
    if (grp_[g].armed && static_cast<int32_t>(now_ - grp_[g].deadline) > 0) return g;
  }
  return -1;
}

}  // namespace ak
