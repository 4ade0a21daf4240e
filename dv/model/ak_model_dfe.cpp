// =============================================================================
// ak_model_dfe.cpp : capture channels of the front end
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

// =============================================================================
// Ring banks
// =============================================================================

uint32_t Model::ring_mask(int c) const {
  uint32_t mask = 0;
  for (int p = 0; p < 5; ++p) {
    if (chan_[c].ports >> p & 1) mask |= 1u << chan_[c].bank[p];
  }
  return mask;
}

bool Model::ring_owned_by(int c, Owner owner) const {
  const uint32_t mask = ring_mask(c);
  for (int bank = 0; bank < kBanks; ++bank) {
    if ((mask >> bank & 1) && banks_[bank].owner != owner) return false;
  }
  return mask != 0;
}

// A testbench that sees ak_mem's bank status reports every owner change with
// the edge X from which it is shown
void Model::owner_seen(int bank, int code, uint32_t edge) {
  owners_seen_ = true;
  seen_owner_[bank & 15] = Owner{(code >> 5) & 3, code & 31};
  seen_edge_[bank & 15] = edge;
  capture_advance(now_);
}

// Whether every ring bank is shown with that owner, and from which edge
bool Model::ring_seen_since(int c, Owner owner, uint32_t &edge) const {
  const uint32_t mask = ring_mask(c);
  bool first = true;
  for (int bank = 0; bank < kBanks; ++bank) {
    if (!(mask >> bank & 1)) continue;
    if (seen_owner_[bank] != owner) return false;
    if (first || static_cast<int32_t>(seen_edge_[bank] - edge) > 0) edge = seen_edge_[bank];
    first = false;
  }
  return mask != 0;
}

// ARMING and HANDING end at edge X + 2 of the shown owners. The change is
// made at that edge even when the model learns of it later.
void Model::capture_advance(uint32_t now) {
  if (!owners_seen_) return;
  for (int c = 0; c < kChannels; ++c) {
    const Channel &ch = chan_[c];
    const Owner wanted = ch.state == kChanArming ? Owner{kOwnChan, c} : Owner{kOwnGroup, ch.group};
    uint32_t edge = 0;
    if (ch.state != kChanArming && ch.state != kChanHanding) continue;
    if (!ring_seen_since(c, wanted, edge) || static_cast<int32_t>(now - (edge + 2)) < 0) continue;
    const uint32_t saved = now_;
    now_ = static_cast<int32_t>(saved - (edge + 2)) > 0 ? edge + 2 : saved;
    capture_log_edge(now_);
    capture_update(c);
    now_ = saved;
  }
}

// =============================================================================
// State changes that follow ownership
// =============================================================================

// Without a testbench that shows the bank status, ownership moves at once
// in the model and a channel passes through ARMING and HANDING as soon as
// the banks allow it. With one, the channel stays in either state until edge
// X + 2 of the owners shown (ak_dfe.rst 3.2).
bool Model::capture_leaves(int c, Owner owner) const {
  if (!ring_owned_by(c, owner)) return false;
  if (!owners_seen_) return true;
  uint32_t edge = 0;
  return ring_seen_since(c, owner, edge) && static_cast<int32_t>(now_ - (edge + 2)) >= 0;
}

void Model::capture_update(int c) {
  Channel &ch = chan_[c];
  const Owner mine{kOwnChan, c};
  const Owner packet{kOwnGroup, ch.group};

  if (ch.state == kChanArming && capture_leaves(c, mine)) ch.state = kChanArmed;

  if (ch.state == kChanHanding && !ch.abort_wait && capture_leaves(c, packet)) {
    ch.state = kChanTriggered;
    ch.detect_edge = now_;
    capture_post(ch.group, c == 0 ? kEvDetect0 : kEvDetect1);
  }

  if (ch.state == kChanTriggered && !ch.abort_wait && ring_owned_by(c, mine) && ctl_release_) {
    capture_ring_back_late(c);
    return;
  }
  if (ch.state == kChanTriggered && !ch.abort_wait && ring_owned_by(c, mine)) {
    if (ch.held) {
      capture_trigger(c, true);
    } else {
      ch.state = kChanArmed;
      ch.fill = ch.intact;
    }
  }

  // watermark; a level above 1,024 still sets the flag, it only posts nothing
  if (ch.wmark == 0) return;
  if (ch.fill < ch.wmark) set_wmark_flag(c, true);
  if (ch.wmark <= 1024 && ch.state == kChanTriggered && !ch.abort_wait && ch.wmark_flag && ch.fill >= ch.wmark) {
    capture_post(ch.group, c == 0 ? kEvWmark0 : kEvWmark1);
    set_wmark_flag(c, false);
  }
}

void Model::set_wmark_flag(int c, bool flag) {
  Channel &ch = chan_[c];
  if (ch.wmark_flag == flag) return;
  while (!ch.wmark_log.empty() && now_ - ch.wmark_log.front().first > 2 * kFlowKept) {
    ch.wmark_log.erase(ch.wmark_log.begin());
  }
  ch.wmark_log.emplace_back(now_, ch.wmark_flag);
  ch.wmark_flag = flag;
}

// A controller store to CAP_WMARK reaches the model with its retire record,
// but the level is held from four cycles before it (ak_cfg.rst 3.2). The
// flag and the compare of those edges are replayed with the new level. FILL
// at edge t counts the samples presented up to edge t - 2, because a sample
// is registered at its edge and leaves for the bank at the next one.
void Model::capture_wmark_late(int c, uint32_t value) {
  Channel &ch = chan_[c];
  const uint32_t level = value & 0x7ff;
  const uint32_t taken = now_ - kWindowTaken;
  bool flag = ch.wmark_flag;
  for (auto it = ch.wmark_log.rbegin(); it != ch.wmark_log.rend(); ++it) {
    if (static_cast<int32_t>(it->first - taken) > 0) flag = it->second;
  }
  ch.wmark = level;
  if (level != 0) {
    for (uint32_t t = taken + 1; static_cast<int32_t>(t - now_) <= 0; ++t) {
      uint32_t later = 0;
      for (const FlowRecord &r : ch.flow) {
        if (static_cast<int32_t>(r.time - (t - 2)) > 0 && !r.dropped) later++;
      }
      const uint32_t fill = ch.fill - std::min(later, ch.fill);
      if (fill < level) {
        flag = true;
      } else if (level <= 1024 && flag && ch.state == kChanTriggered && !ch.abort_wait) {
        capture_post(ch.group, c == 0 ? kEvWmark0 : kEvWmark1);
        flag = false;
      }
    }
  }
  set_wmark_flag(c, flag);
  capture_update(c);
}

void Model::capture_trigger(int c, bool held) {
  Channel &ch = chan_[c];
  uint32_t keep = 0;
  if (held) {
    ch.trig = (ch.wr - ch.age) & 0xffff;
    keep = std::min(ch.age + ch.held_pre, ch.intact);
    ch.held = false;
  } else {
    ch.trig = ch.wr;
    keep = std::min(ch.pre, ch.fill);
  }
  ch.base = (ch.wr - keep) & 0xffff;
  ch.fill = keep;
  ch.state = kChanHanding;
  ch.hold_since = now_;

  // hand-over of every bank the channel owns with no ticket
  for (Bank &bk : banks_) {
    if (bk.owner != Owner{kOwnChan, c} || !bk.queue.empty()) continue;
    if (!capture_log_.empty()) capture_log_.back().owners.emplace_back(static_cast<int>(&bk - banks_.data()), bk.owner);
    bk.owner = Owner{kOwnGroup, ch.group};
  }
  capture_update(c);
}

// A software trigger and a detector fire at one edge are one trigger
void Model::capture_trigger_request(int c) {
  Channel &ch = chan_[c];
  if (!ch.enable) return;
  if (ch.triggered && ch.last_trigger == now_) return;
  ch.triggered = true;
  ch.last_trigger = now_;
  if (ch.state == kChanArmed && !(aborting_ >> ch.group & 1)) {
    capture_trigger(c, false);
  } else if ((ch.state == kChanArmed || ch.state == kChanHanding || ch.state == kChanTriggered) && !ch.held) {
    ch.held = true;
    ch.age = 0;
    ch.held_pre = ch.pre;
    ch.held_wr = ch.wr;
  }
}

// A search point drops a held trigger from before the index and mutes the
// fires that act from the edge of the write on, until the detector sample of
// the restart sample is decided.
void Model::capture_search_point(int c, uint32_t index) {
  Channel &ch = chan_[c];
  auto before = [](uint32_t a, uint32_t b) { return ((a - b) & 0xffff) >= 32768; };
  ch.search_index = index & 0xffff;
  ch.search_edge = now_;
  ch.search_from = true;
  ch.search_decide = false;
  ch.search_mute = true;
  if (ch.held && before(ch.held_wr, ch.search_index)) ch.held = false;
  if (ch.trigger_due && static_cast<int32_t>(ch.trigger_time - now_) >= 0) ch.trigger_due = false;
}

// A fire acts as a software trigger ten edges after its sample
void Model::capture_due(uint32_t now) {
  agc_due(now);
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chan_[c];
    if (ch.trigger_due && static_cast<int32_t>(now - ch.trigger_time) >= 0) {
      ch.trigger_due = false;
      const uint32_t saved = now_;
      now_ = ch.trigger_time;
      capture_log_edge(now_);
      capture_trigger_request(c);
      now_ = saved;
    }
  }
}

void Model::capture_trig(int c, uint32_t value) {
  if ((value & 2) && chan_[c].enable) capture_search_point(c, value >> 16);
  if (value & 1) capture_trigger_request(c);
}

// =============================================================================
// Edge log and late CAP_TRIG
// =============================================================================

// An edge that takes a sample, a fire or an owner change opens a log entry
// before any of it is handled. Edges with none of them need no entry.
void Model::capture_log_edge(uint32_t now) {
  if (!chan_[0].enable && !chan_[1].enable) {
    capture_log_.clear();
    return;
  }
  if (!capture_log_.empty() && static_cast<int32_t>(now - capture_log_.back().time) <= 0) return;
  while (!capture_log_.empty() && now - capture_log_.front().time > kFlowKept) capture_log_.pop_front();
  CaptureEdge &edge = capture_log_.emplace_back();
  edge.time = now;
  edge.before = chan_;
  edge.gain_before = gain_;
  edge.agc_pending_before = agc_pending_;
  edge.gain_log_before = gain_log_;
  edge.overflow_before = (irq_status_ & kIrqOverflow) != 0;
}

// A register write, an abort or a ring return changed capture state outside
// the sample flow
void Model::capture_foreign() {
  if (capture_replay_) return;
  foreign_seen_ = true;
  foreign_at_ = now_;
}

void Model::capture_store(int bank, int word, uint32_t value) {
  uint32_t &slot = banks_[bank].word[word];
  if (!capture_log_.empty()) {
    capture_log_.back().words.push_back({static_cast<uint32_t>(bank), static_cast<uint32_t>(word), slot});
  }
  slot = value;
}

// A replayed edge posts again only what its first run did not post
void Model::capture_post(int group, int ev) {
  if (capture_replay_) {
    auto it = std::find(replay_posts_.begin(), replay_posts_.end(), std::make_pair(group, ev));
    if (it != replay_posts_.end()) {
      replay_posts_.erase(it);
      if (!capture_log_.empty()) capture_log_.back().posts.emplace_back(group, ev);
      return;
    }
  }
  if (!capture_log_.empty()) capture_log_.back().posts.emplace_back(group, ev);
  post_group(group, ev);
}

// A controller store to CAP_TRIG reaches the model with its retire record,
// five cycles after the front end took it at edge e (ak_cfg.rst 3.2). The
// edges from e on are undone, the write is applied at e, and the edges are
// handled again with their samples. Events of the first run are kept. When
// something other than samples changed capture state in those edges, the
// write acts at the record instead.
void Model::capture_trig_late(int c, uint32_t value) {
  const uint32_t taken = now_ - kWindowTaken;
  size_t first = capture_log_.size();
  for (size_t k = 0; k < capture_log_.size(); ++k) {
    if (static_cast<int32_t>(capture_log_[k].time - taken) >= 0) {
      first = k;
      break;
    }
  }
  const bool foreign = foreign_seen_ && static_cast<int32_t>(foreign_at_ - taken) >= 0;
  if (first == capture_log_.size() || foreign || capture_replay_) {
    capture_trig(c, value);
    return;
  }

  // undo, newest first
  for (size_t k = capture_log_.size(); k-- > first;) {
    const CaptureEdge &edge = capture_log_[k];
    for (auto it = edge.words.rbegin(); it != edge.words.rend(); ++it) banks_[(*it)[0]].word[(*it)[1]] = (*it)[2];
    for (auto it = edge.owners.rbegin(); it != edge.owners.rend(); ++it) banks_[it->first].owner = it->second;
  }
  const CaptureEdge &start = capture_log_[first];
  chan_ = start.before;
  gain_ = start.gain_before;
  agc_pending_ = start.agc_pending_before;
  gain_log_ = start.gain_log_before;
  if (start.overflow_before) irq_status_ |= kIrqOverflow;
  else irq_status_ &= ~kIrqOverflow;
  std::vector<CaptureEdge> redo(capture_log_.begin() + static_cast<std::ptrdiff_t>(first), capture_log_.end());
  capture_log_.erase(capture_log_.begin() + static_cast<std::ptrdiff_t>(first), capture_log_.end());
  replay_posts_.clear();
  for (const CaptureEdge &edge : redo) replay_posts_.insert(replay_posts_.end(), edge.posts.begin(), edge.posts.end());

  // the write at edge e, after the changes due before it
  const uint32_t record = now_;
  capture_replay_ = true;
  now_ = taken;
  capture_advance(taken);
  capture_due(taken - 1);
  capture_trig(c, value);
  for (const CaptureEdge &edge : redo) {
    now_ = edge.time;
    capture_advance(edge.time);
    capture_due(edge.time);
    if (edge.sampled) sample_cycle(edge.valid, edge.i_value, edge.q_value);
  }
  now_ = record;
  capture_advance(record);
  capture_due(record);
  capture_replay_ = false;
  replay_posts_.clear();
}

// =============================================================================
// Detector and AGC
// =============================================================================

void Model::detector_sample(int c, int i_raw, int q_raw) {
  Channel &ch = chan_[c];
  const int delay = ((ch.det_cfg >> 8) & 31) ? static_cast<int>((ch.det_cfg >> 8) & 31) : 32;
  const int window = ((ch.det_cfg >> 16) & 31) ? static_cast<int>((ch.det_cfg >> 16) & 31) : 32;
  const int shift = (ch.det_cfg >> 24) & 15;
  const int64_t i_now = (i_raw & 0x800) ? (i_raw & 0xfff) - 4096 : (i_raw & 0xfff);
  const int64_t q_now = (q_raw & 0x800) ? (q_raw & 0xfff) - 4096 : (q_raw & 0xfff);

  // delayed sample, zero before the first
  const uint32_t n = ch.samples;
  const int64_t i_old = n >= static_cast<uint32_t>(delay) ? ch.delay_i[(n - delay) % 32] : 0;
  const int64_t q_old = n >= static_cast<uint32_t>(delay) ? ch.delay_q[(n - delay) % 32] : 0;
  ch.delay_i[n % 32] = i_now;
  ch.delay_q[n % 32] = q_now;

  // window sums
  const int64_t cr = i_now * i_old + q_now * q_old;
  const int64_t ci = q_now * i_old - i_now * q_old;
  const int64_t p = i_old * i_old + q_old * q_old;
  if (n >= static_cast<uint32_t>(window)) {
    const uint32_t out = (n - window) % 32;
    ch.sum_cr -= ch.win_cr[out];
    ch.sum_ci -= ch.win_ci[out];
    ch.sum_p -= ch.win_p[out];
  }
  ch.win_cr[n % 32] = cr;
  ch.win_ci[n % 32] = ci;
  ch.win_p[n % 32] = p;
  ch.sum_cr += cr;
  ch.sum_ci += ci;
  ch.sum_p += p;
  ch.samples = n + 1;

  const int64_t abs_cr = ch.sum_cr < 0 ? -ch.sum_cr : ch.sum_cr;
  const int64_t abs_ci = ch.sum_ci < 0 ? -ch.sum_ci : ch.sum_ci;
  const int64_t magnitude = std::max(abs_cr, abs_ci) + std::min(abs_cr, abs_ci) / 2;
  const int64_t power = ch.sum_p;
  const int64_t th_hi = ch.det_thr & 0xff;
  const int64_t th_lo = (ch.det_thr >> 8) & 0xff;
  const int64_t gate_factor = (ch.det_thr >> 16) & 0xff;
  const uint32_t dwell = ((ch.det_thr >> 24) & 0xff) ? ((ch.det_thr >> 24) & 0xff) : 1;
  const bool hi = power > 0 && 256 * magnitude >= th_hi * power;
  const bool lo = power > 0 && 256 * magnitude >= th_lo * power;
  const bool gate = 16 * power > gate_factor * ch.nf;
  // The estimate holds while the channel owes or holds a packet. The sample
  // strobed at the trigger edge itself still counts, as the design's
  // detector takes it one register later (ak_dfe.rst 8.3).
  const bool held = (ch.state == kChanHanding || ch.state == kChanTriggered) && now_ != ch.hold_since;
  if (!held) ch.nf = ch.nf - (ch.nf >> shift) + (power >> shift);

  // decision; the restart sample of a search point starts from SEARCH
  if (ch.search_decide) {
    ch.search_decide = false;
    ch.search_mute = false;
    ch.det_state = 0;
    ch.det_count = 0;
  }
  if (ch.settle > 0) {
    ch.settle--;
    ch.det_state = 0;
    ch.det_count = 0;
    return;
  }

  // AGC, for each sample that reaches this step while ARMED. The step acts
  // at edge k + 10 on the words as they stand then. The settle count is
  // loaded now from the words that the steps already decided will leave,
  // because the next samples are decided before that edge in the model.
  if ((ch.agc_cfg & 1) && ch.state == kChanArmed) {
    AgcStep agc;
    agc.edge = now_ + kAgcLag;
    agc.chan = c;
    agc.map = (ch.agc_cfg >> 4) & 15;
    agc.step = (ch.agc_cfg >> 8) & 63;
    agc.direction = power > static_cast<int64_t>(ch.agc_hi) ? -1 : power < static_cast<int64_t>(ch.agc_lo) ? 1 : 0;
    if (agc.direction != 0 && agc.map != 0) {
      const uint32_t words = agc_projected(agc.edge);
      if (agc_words(words, {agc}, false, 0) != words) ch.settle = ch.agc_cfg >> 16;
      agc_pending_.push_back(agc);
    }
  }

  if (!((ch.det_cfg >> 4) & 1)) {
    ch.det_state = 0;
    return;
  }
  bool fire = false;
  switch (ch.det_state) {
    case 0:
      if (hi && gate) {
        ch.det_count = 1;
        if (ch.det_count >= dwell) fire = true;
        else ch.det_state = 1;
      }
      break;
    case 1:
      if (lo && gate) {
        ch.det_count++;
        if (ch.det_count >= dwell) fire = true;
      } else {
        ch.det_state = 0;
        ch.det_count = 0;
      }
      break;
    default:
      if (!lo) ch.det_state = 0;
      break;
  }
  if (fire) {
    ch.det_state = 2;
    ch.det_count = 0;
    if (ch.fires < 0xffff) ch.fires++;
    if (!ch.search_mute) {
      ch.trigger_due = true;
      ch.trigger_time = now_ + 10;
    }
  }
}

// =============================================================================
// Gain words
// =============================================================================

// Words after the AGC steps of one edge, decided from the words before it.
// A stepping AGC sets every word it maps, over a GAIN write at that edge, and
// channel 0 is applied last so that it takes the words that both map.
uint32_t Model::agc_words(uint32_t base, const std::vector<AgcStep> &steps, bool written, uint32_t value) const {
  uint32_t words = written ? value : base;
  for (int c = kChannels - 1; c >= 0; --c) {
    for (const AgcStep &agc : steps) {
      if (agc.chan != c) continue;
      uint32_t next = base;
      bool changed = false;
      for (int k = 0; k < 4; ++k) {
        if (!(agc.map >> k & 1)) continue;
        const int word = (base >> (8 * k)) & 63;
        const int moved = agc.direction < 0 ? std::max(word - agc.step, 0) : std::min(word + agc.step, 63);
        if (moved == word) continue;
        next = (next & ~(0x3fu << (8 * k))) | static_cast<uint32_t>(moved) << (8 * k);
        changed = true;
      }
      if (!changed) continue;
      for (int k = 0; k < 4; ++k) {
        if (agc.map >> k & 1) words = (words & ~(0x3fu << (8 * k))) | (next & (0x3fu << (8 * k)));
      }
    }
  }
  return words;
}

// Words before the given edge if only the pending steps act until then
uint32_t Model::agc_projected(uint32_t edge) const {
  uint32_t words = gain_;
  size_t k = 0;
  while (k < agc_pending_.size() && static_cast<int32_t>(agc_pending_[k].edge - edge) < 0) {
    std::vector<AgcStep> steps;
    const uint32_t at = agc_pending_[k].edge;
    while (k < agc_pending_.size() && agc_pending_[k].edge == at) steps.push_back(agc_pending_[k++]);
    words = agc_words(words, steps, false, 0);
  }
  return words;
}

void Model::agc_due(uint32_t now) {
  while (!agc_pending_.empty() && static_cast<int32_t>(agc_pending_.front().edge - now) <= 0) {
    GainEdge entry;
    entry.edge = agc_pending_.front().edge;
    entry.before = gain_;
    while (!agc_pending_.empty() && agc_pending_.front().edge == entry.edge) {
      entry.steps.push_back(agc_pending_.front());
      agc_pending_.pop_front();
    }
    gain_ = agc_words(gain_, entry.steps, false, 0);
    gain_log_.push_back(entry);
  }
  while (!gain_log_.empty() && static_cast<int32_t>(now - gain_log_.front().edge) > static_cast<int32_t>(kGainEdgeKept)) {
    gain_log_.pop_front();
  }
}

// A GAIN write reaches the model after the edge that took it. The steps of
// that edge and later ones are applied again over the written words.
void Model::gain_write(uint32_t taken, uint32_t value) {
  agc_due(now_);
  size_t first = gain_log_.size();
  for (size_t k = 0; k < gain_log_.size(); ++k) {
    if (static_cast<int32_t>(gain_log_[k].edge - taken) >= 0) {
      first = k;
      break;
    }
  }
  std::vector<GainEdge> later(gain_log_.begin() + static_cast<std::ptrdiff_t>(first), gain_log_.end());
  gain_log_.erase(gain_log_.begin() + static_cast<std::ptrdiff_t>(first), gain_log_.end());
  uint32_t words = later.empty() ? gain_ : later.front().before;
  if (later.empty() || later.front().edge != taken) {
    GainEdge entry;
    entry.edge = taken;
    entry.before = words;
    entry.written = true;
    entry.value = value;
    gain_log_.push_back(entry);
    words = value;
  }
  for (GainEdge &entry : later) {
    if (entry.edge == taken) {
      entry.written = true;
      entry.value = value;
    }
    entry.before = words;
    words = agc_words(words, entry.steps, entry.written, entry.value);
    gain_log_.push_back(entry);
  }
  gain_ = words;
}

// Words on the gain port after the given edge, which must not be later than
// the model's time
uint32_t Model::gain_at(uint32_t edge) const {
  for (const GainEdge &entry : gain_log_) {
    if (static_cast<int32_t>(entry.edge - edge) > 0) return entry.before;
  }
  return gain_;
}

void Model::capture_rearm(int group) {
  capture_foreign();
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chan_[c];
    if (ch.group != group) continue;
    if (ch.state == kChanArmed && ch.held) {
      capture_trigger(c, true);
      continue;
    }
    if (ch.state != kChanHanding && ch.state != kChanTriggered) continue;
    ch.abort_wait = false;
    if (ch.state == kChanHanding) ch.state = kChanTriggered;
    capture_update(c);
  }
}

// =============================================================================
// Samples
// =============================================================================

// A controller store to CAP_REL is taken by the front end five cycles before
// its retire record (ak_cfg.rst 3.2), and the freed space serves the samples
// from the next edge on (ak_dfe.rst 3.6). The model sees the store at the
// record, so it checks the amount against the fill before the samples written
// since then and writes the samples it dropped since then where the release
// makes room.
void Model::capture_release_late(int c, uint32_t value) {
  Channel &ch = chan_[c];
  const uint32_t taken = now_ - kWindowTaken;
  uint32_t written_since = 0;
  for (const FlowRecord &r : ch.flow) {
    if (static_cast<int32_t>(r.time - taken) > 0 && !r.dropped) written_since++;
  }
  const uint32_t amount = ((value & 0xffff) - ch.base) & 0xffff;
  const uint32_t fill_then = ch.fill - std::min(written_since, ch.fill);
  if ((ch.state != kChanHanding && ch.state != kChanTriggered) || amount > fill_then) {
    ch.stat_flags |= 1u << 9;
    return;
  }
  ch.base = value & 0xffff;
  ch.fill -= amount;

  int redone = 0;
  int dropped = 0;
  const FlowRecord *first_drop = nullptr;
  for (FlowRecord &r : ch.flow) {
    if (static_cast<int32_t>(r.time - taken) <= 0 || !r.dropped) continue;
    dropped++;
    if (!first_drop) first_drop = &r;
    if (ch.fill >= 1024) continue;
    for (int p = 0; p < 5; ++p) {
      if (!(ch.ports >> p & 1)) continue;
      Bank &bk = banks_[ch.bank[p]];
      if (bk.home == Owner{kOwnChan, c}) capture_store(ch.bank[p], ch.wr % 1024, r.word[p]);
    }
    r.dropped = false;
    ch.wr = (ch.wr + 1) & 0xffff;
    ch.fill++;
    if (ch.intact < 1024) ch.intact++;
    if (ch.held && ch.age < 1024) ch.age++;
    if (ch.drop != 0 && ch.drop != 0xffffffffu) ch.drop--;
    redone++;
  }
  if (first_drop && redone == dropped) {
    if (!first_drop->ovf_before) ch.stat_flags &= ~(1u << 8);
    if (!first_drop->irq_before) irq_status_ &= ~kIrqOverflow;
  }
  capture_update(c);
}

// A controller release that returns the ring reaches the model with its
// retire record, while ak_mem shows the new owner from two edges before it
// and the channel takes the return with the sample presented one edge before
// it (ak_dfe.rst 3.2, ak_mem.rst 6.2). The samples from that edge on are taken
// back, the return is applied, and they are handled again.
void Model::capture_ring_back_late(int c) {
  Channel &ch = chan_[c];
  ctl_release_ = false;
  const uint32_t edge = now_ - 1;
  std::vector<FlowRecord> redo;
  while (!ch.flow.empty() && static_cast<int32_t>(ch.flow.back().time - edge) >= 0) {
    redo.insert(redo.begin(), ch.flow.back());
    ch.flow.pop_back();
  }
  for (auto it = redo.rbegin(); it != redo.rend(); ++it) {
    for (int p = 0; p < 5; ++p) {
      if (it->old_bank[p] >= 0) capture_store(it->old_bank[p], it->wr_before % 1024, it->old_word[p]);
    }
  }
  if (!redo.empty()) {
    const FlowRecord &first = redo.front();
    ch.wr = first.wr_before;
    ch.fill = first.fill_before;
    ch.intact = first.intact_before;
    ch.age = first.age_before;
    ch.drop = first.drop_before;
    ch.stat_flags = first.flags_before;
    if (!first.irq_before) irq_status_ &= ~kIrqOverflow;
  }

  // the return
  if (ch.held) {
    LateHeld &late = late_held_[c];
    late.valid = true;
    late.at = now_;
    late.edge = edge;
    late.before = ch;
    late.redo = redo;
    for (int b = 0; b < kBanks; ++b) late.owners[b] = banks_[b].owner;
    capture_trigger(c, true);
  } else {
    ch.state = kChanArmed;
    ch.fill = ch.intact;
  }

  for (FlowRecord &r : redo) {
    int written[5] = {-1, -1, -1, -1, -1};
    r.dropped = false;
    for (int p = 0; p < 5; ++p) r.old_bank[p] = -1;
    capture_flow(c, r, written);
  }
}

// A held trigger is not applied in the first cycle of its group's abort,
// also when the ring comes back in it (ak_dfe.rst 3.9). The record of a
// release that returns the ring goes ahead of an abort that starts in its
// cycle, so the abort takes the trigger back out of the late return: the
// samples since the return are undone, the ring goes to ARMED with the
// trigger still held, and the samples are handled again.
void Model::capture_unapply_late_held(int c) {
  LateHeld &late = late_held_[c];
  late.valid = false;
  Channel &ch = chan_[c];
  for (auto it = ch.flow.rbegin(); it != ch.flow.rend(); ++it) {
    if (static_cast<int32_t>(it->time - late.edge) < 0) break;
    for (int p = 0; p < 5; ++p) {
      if (it->old_bank[p] >= 0) capture_store(it->old_bank[p], it->wr_before % 1024, it->old_word[p]);
    }
  }
  for (int b = 0; b < kBanks; ++b) {
    if (late.owners[b] == Owner{kOwnChan, c} && banks_[b].owner == Owner{kOwnGroup, ch.group}) {
      banks_[b].owner = late.owners[b];
    }
  }
  ch = late.before;
  ch.state = kChanArmed;
  ch.fill = ch.intact;
  for (FlowRecord &r : late.redo) {
    int written[5] = {-1, -1, -1, -1, -1};
    r.dropped = false;
    for (int p = 0; p < 5; ++p) r.old_bank[p] = -1;
    capture_flow(c, r, written);
  }
}

// Flow rules of one lead-port sample of a channel (ak_dfe.rst 3.4)
void Model::capture_flow(int c, FlowRecord record, int *written) {
  Channel &ch = chan_[c];
  record.wr_before = ch.wr;
  record.fill_before = ch.fill;
  record.intact_before = ch.intact;
  record.age_before = ch.age;
  record.drop_before = ch.drop;
  record.flags_before = ch.stat_flags;
  record.ovf_before = (ch.stat_flags >> 8) & 1;
  record.irq_before = (irq_status_ & kIrqOverflow) != 0;
  if (ch.state != kChanArmed) {
    while (!ch.flow.empty() && now_ - ch.flow.front().time > kFlowKept) ch.flow.erase(ch.flow.begin());
  }
  if (ch.state != kChanArmed && ch.fill >= 1024) {
    record.dropped = true;
    ch.flow.push_back(record);
    if (ch.drop != 0xffffffffu) ch.drop++;
    ch.stat_flags |= 1u << 8;
    irq_status_ |= kIrqOverflow;
    return;
  }
  for (int p = 0; p < 5; ++p) {
    if (!(ch.ports >> p & 1) || written[p] >= 0) continue;
    written[p] = c;
    Bank &bk = banks_[ch.bank[p]];
    if (bk.home == Owner{kOwnChan, c}) {
      record.old_bank[p] = ch.bank[p];
      record.old_word[p] = bk.word[ch.wr % 1024];
      capture_store(ch.bank[p], ch.wr % 1024, record.word[p]);
    }
  }
  if (ch.state != kChanArmed) ch.flow.push_back(record);
  ch.wr = (ch.wr + 1) & 0xffff;
  if (ch.fill < 1024) ch.fill++;
  if (ch.intact < 1024) ch.intact++;
  if (ch.held && ch.age < 1024) ch.age++;
  capture_update(c);
}

void Model::sample_cycle(uint32_t valid, const int *i_value, const int *q_value) {
  int written[5] = {-1, -1, -1, -1, -1};
  capture_due(now_);
  capture_log_edge(now_);
  if (!capture_log_.empty() && capture_log_.back().time == now_) {
    CaptureEdge &edge = capture_log_.back();
    edge.sampled = true;
    edge.valid = valid;
    std::copy(i_value, i_value + 5, edge.i_value);
    std::copy(q_value, q_value + 5, edge.q_value);
  }

  // restart sample of a search point: the first lead sample taken from the
  // edge after the write on with WR at or past the index
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chan_[c];
    if (!ch.search_from || !ch.enable || ch.ports == 0 || now_ == ch.search_edge) continue;
    int lead = 0;
    while (!(ch.ports >> lead & 1)) lead++;
    const bool taken = (valid >> lead & 1) &&
                       (ch.state == kChanArmed || ch.state == kChanHanding || ch.state == kChanTriggered);
    if (taken && ((ch.wr - ch.search_index) & 0xffff) < 32768) {
      ch.search_from = false;
      ch.search_decide = true;
    }
  }

  // detectors see strobes from the edge after the enable
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chan_[c];
    const int port = ch.det_cfg & 7;
    if (ch.enable && port < 5 && (valid >> port & 1) && now_ != ch.enabled_at) {
      detector_sample(c, i_value[port], q_value[port]);
    }
  }

  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chan_[c];
    if (!ch.enable || ch.ports == 0) continue;
    int lead = 0;
    while (!(ch.ports >> lead & 1)) lead++;
    for (int p = 0; p < 5; ++p) {
      if ((ch.ports >> p & 1) && ((valid >> p) & 1) != ((valid >> lead) & 1)) ch.stat_flags |= 1u << 10;
    }
    if (!(valid >> lead & 1)) continue;
    if (ch.state != kChanArmed && ch.state != kChanHanding && ch.state != kChanTriggered) continue;

    // flow rules
    FlowRecord record;
    record.time = now_;
    for (int p = 0; p < 5; ++p) {
      record.word[p] = (static_cast<uint32_t>(i_value[p] & 0xfff) << 4) |
                       (static_cast<uint32_t>(q_value[p] & 0xfff) << 20);
    }
    capture_flow(c, record, written);
  }
}

}  // namespace ak
