// =============================================================================
// ak_model_vit.cpp : Viterbi decoder jobs, bit-exact
// =============================================================================

#include <algorithm>
#include <map>

#include "ak_model.h"

namespace ak {

namespace {

constexpr int kVitStates    = 64;
constexpr int kStateWords   = kVitStateWords;
constexpr uint32_t kMarker  = 0x7e11;
constexpr int kDepth        = 104;
constexpr int kSegment      = 16;
constexpr int kKeptMax      = kDepth - kSegment;
constexpr int kMaxSpread    = 768;
constexpr int kFirstSteps   = 6;
constexpr uint32_t kMetric  = 4096;

int parity(uint32_t value) { return __builtin_popcount(value) & 1; }

// a ranks above b in the modulo compare of path metrics
bool above(uint32_t a, uint32_t b) {
  const uint32_t diff = (a - b) % kMetric;
  return diff >= 1 && diff <= 2047;
}

int best_state(const uint32_t *pm) {
  int best = 0;
  for (int s = 1; s < kVitStates; ++s) {
    if (above(pm[s], pm[best])) best = s;
  }
  return best;
}

int soft_value(uint32_t word, int index) {
  const int raw = (word >> (8 * index)) & 0x3f;
  return raw >= 32 ? raw - 64 : raw;
}

// Block step of the last decided bit plus one, for a job that is not last
int64_t decided_end(int64_t tau_end) {
  if (tau_end < kDepth) return 0;
  return kSegment * ((tau_end - kKeptMax) / kSegment);
}

}  // namespace

// =============================================================================
// Viterbi decoder
// =============================================================================

JobResult Model::run_vit(const Job &job) {
  JobResult result;
  const Descriptor in = Descriptor::decode(job.desc[0][0], job.desc[0][1]);
  const Descriptor out = Descriptor::decode(job.desc[1][0], job.desc[1][1]);
  const uint32_t g0 = job.param[0] & 0x7f;
  const uint32_t g1 = (job.param[0] >> 8) & 0x7f;
  const bool first = (job.param[0] >> 16) & 1;
  const bool last = (job.param[0] >> 17) & 1;
  const bool cont = (job.param[0] >> 18) & 1;
  const bool trunc = (job.param[0] >> 19) & 1;
  const bool equal = (job.param[0] >> 20) & 1;
  const int steps = job.param[1] & 0xfff;
  const int s0 = (job.param[1] >> 16) & 0x3ff;
  const uint32_t keep0 = job.param[2] & 0xff;
  const uint32_t keep1 = (job.param[2] >> 8) & 0xff;
  const int period = ((job.param[2] >> 16) & 7) + 1;
  const int n1 = out.count;
  Bank &out_bank = banks_[out.bank];

  auto error = [&result] {
    result = JobResult();
    result.status = kCplRefused;
    return result;
  };
  auto bounds = [&result] {
    result = JobResult();
    result.status = kCplBounds;
    return result;
  };

  // configuration check
  if (job.op != 0x01) return error();
  if (job.desc_mask != 0x3) return error();
  if (in.dir != 0 || in.mode != kModeLinear) return error();
  if (g0 == 0 || g1 == 0) return error();
  if (((keep0 | keep1) & ((1u << period) - 1)) == 0) return error();
  if (steps == 0) return error();
  if (first == cont) return error();
  if (first && !last && steps < kFirstSteps) return error();
  const bool chained = !(first && last);
  if (chained) {
    if (s0 + kStateWords > kBankWords) return error();
    if (s0 < out.lo || s0 + kStateWords - 1 > out.hi) return error();
    if (s0 < out.base + n1 && out.base < s0 + kStateWords) return error();
  }

  // decoder state: block step, phase, metrics and decision rows by step
  int64_t tau = 0;
  int phase = 0;
  int64_t u_start = 0;
  uint32_t carried = 0;
  uint32_t pm[kVitStates];
  std::map<int64_t, uint64_t> rows;
  auto outputs = [](int64_t tau_end, bool is_last) { return is_last ? tau_end : decided_end(tau_end); };

  if (first) {
    for (int s = 0; s < kVitStates; ++s) pm[s] = (equal || s == 0) ? 0 : 3072;
  } else {
    // restore
    const uint32_t *area = &out_bank.word[s0];
    const uint32_t header = area[0];
    const int kept = header & 0x7f;
    phase = (header >> 8) & 7;
    if ((header >> 16) != kMarker || phase >= period) return error();
    tau = area[1];
    const int64_t saved_kept = tau - decided_end(tau);
    if (kept != saved_kept) return error();
    u_start = tau - kept;
    carried = area[2];
    for (int s = 0; s < kVitStates; ++s) {
      const int bit = 12 * s;
      const uint64_t low = area[20 + bit / 32];
      const uint64_t high = (bit % 32 > 20) ? area[20 + bit / 32 + 1] : 0;
      pm[s] = static_cast<uint32_t>(((low | high << 32) >> (bit % 32)) & 0xfff);
    }

    // spread check, offsets from PM[0] as signed 12-bit values
    int lowest = 0;
    int highest = 0;
    for (int s = 1; s < kVitStates; ++s) {
      int offset = static_cast<int>((pm[s] - pm[0]) % kMetric);
      if (offset >= 2048) offset -= 4096;
      lowest = std::min(lowest, offset);
      highest = std::max(highest, offset);
    }
    if (highest - lowest > kMaxSpread) return error();
    auto row_at = [area](int beat_base, int r) {
      const int word = 4 * (beat_base + r / 2) + 2 * (r % 2);
      return static_cast<uint64_t>(area[word]) | static_cast<uint64_t>(area[word + 1]) << 32;
    };
    const int64_t whole = tau / 8;
    for (int r = 0; r < tau % 8; ++r) rows[8 * whole + r] = row_at(1, r);
    const int slots = (kept - static_cast<int>(tau % 8)) / 8;
    for (int i = 0; i < slots; ++i) {
      const int64_t w = whole - 1 - i;
      for (int r = 0; r < 8; ++r) rows[8 * w + r] = row_at(11 + 4 * i, r);
    }
  }
  const int64_t tau_start = tau;
  const int64_t tau_end = tau_start + steps;
  const int64_t u_end = outputs(tau_end, last);
  const int64_t bits_out = u_end - u_start;

  // Output bit stream of the block: the c bits of the first word that
  // earlier jobs decided come back from the carried word (ak_vit.rst 4.3)
  const int carry_in = static_cast<int>(u_start % 32);
  const int64_t stream_bits = carry_in + bits_out;
  const int64_t words_out = last ? (stream_bits + 31) / 32 : stream_bits / 32;
  if (words_out > n1) return error();

  // soft input stream, read as far as the job needs it. ak_vit.rst 3.5 leaves
  // a fault past the last consumed word open, and the model raises none.
  std::vector<int> in_addr;
  const int in_fault = address_stream(in, in_addr);
  const int64_t values = 4 * static_cast<int64_t>(in.count);
  int64_t consumed = 0;
  bool ran_out = false;
  bool in_bounds_fault = false;
  auto next_value = [&]() {
    if (consumed >= values) {
      ran_out = true;
      return 0;
    }
    const int64_t word = consumed / 4;
    if (in_fault >= 0 && word >= in_fault) {
      in_bounds_fault = true;
      return 0;
    }
    const int value = soft_value(banks_[in.bank].word[in_addr[word]], static_cast<int>(consumed % 4));
    consumed++;
    return value;
  };

  // traceback from step `from` in state `state` down to step `down_to`,
  // keeping the bits of the steps below `keep_below`
  std::vector<uint8_t> decoded(static_cast<size_t>(std::max<int64_t>(bits_out, 0)), 0);
  auto traceback = [&](int64_t from, int state, int64_t down_to, int64_t keep_below) {
    for (int64_t t = from - 1; t >= down_to; --t) {
      if (t >= u_start && t < u_end && t < keep_below) decoded[t - u_start] = (state >> 5) & 1;
      const int bit = static_cast<int>((rows[t] >> state) & 1);
      state = ((state & 31) << 1) | bit;
    }
  };

  // decode
  for (int64_t t = tau_start; t < tau_end; ++t) {
    const int y0 = (keep0 >> phase & 1) ? next_value() : 0;
    const int y1 = (keep1 >> phase & 1) ? next_value() : 0;
    if (in_bounds_fault) return bounds();
    if (ran_out) return error();
    phase = (phase + 1) % period;

    uint32_t next[kVitStates];
    uint64_t row = 0;
    for (int s = 0; s < kVitStates; ++s) {
      uint32_t candidate[2];
      for (int b = 0; b < 2; ++b) {
        const int pred = ((s & 31) << 1) | b;
        const uint32_t reg = static_cast<uint32_t>(s) << 1 | static_cast<uint32_t>(b);
        const int metric = (parity(reg & g0) ? -y0 : y0) + (parity(reg & g1) ? -y1 : y1);
        candidate[b] = (pm[pred] + static_cast<uint32_t>(metric + static_cast<int>(kMetric))) % kMetric;
      }
      const uint32_t diff = (candidate[1] - candidate[0]) % kMetric;
      const int winner = (diff >= 1 && diff <= 2047) ? 1 : 0;
      next[s] = candidate[winner];
      row |= static_cast<uint64_t>(winner) << s;
    }
    std::copy(next, next + kVitStates, pm);
    rows[t] = row;

    // segment decision at tau_k = 16k + 104, when the block goes on past it
    const int64_t now = t + 1;
    if (now >= kDepth && (now - kDepth) % kSegment == 0 && (!last || now < tau_end)) {
      traceback(now, best_state(pm), now - kDepth, now - kDepth + kSegment);
    }
  }

  // final traceback
  const int end_state = last ? (trunc ? best_state(pm) : 0) : best_state(pm);
  if (last) {
    const int64_t segments = tau_end >= kDepth + 1 ? (tau_end - kDepth - 1) / kSegment + 1 : 0;
    traceback(tau_end, end_state, kSegment * segments, tau_end);
  }

  // word w of the job's output stream, carried bits first
  auto stream_word = [&](int64_t w) {
    uint32_t value = 0;
    for (int b = 0; b < 32; ++b) {
      const int64_t i = 32 * w + b;
      bool bit = false;
      if (i < carry_in) {
        bit = (carried >> i) & 1;
      } else if (i < stream_bits) {
        bit = decoded[i - carry_in];
      }
      if (bit) value |= 1u << b;
    }
    return value;
  };

  // output words
  std::vector<int> out_addr;
  Descriptor window = out;
  window.mode = kModeLinear;
  window.step = 0;
  window.dir = 1;
  window.count = static_cast<int>(words_out);
  if (words_out > 0) {
    const int fault = address_stream(window, out_addr);
    for (size_t w = 0; w < out_addr.size(); ++w) {
      out_bank.word[out_addr[w]] = stream_word(static_cast<int64_t>(w));
    }
    if (fault >= 0) return bounds();
  }

  // state area
  if (!last) {
    uint32_t area[kStateWords] = {};
    const int kept = static_cast<int>(tau_end - u_end);
    area[0] = static_cast<uint32_t>(kept) | static_cast<uint32_t>(phase) << 8 | kMarker << 16;
    area[1] = static_cast<uint32_t>(tau_end);
    if (stream_bits % 32 != 0) area[2] = stream_word(words_out);
    auto put_row = [&area](int beat_base, int r, uint64_t row) {
      const int word = 4 * (beat_base + r / 2) + 2 * (r % 2);
      area[word] = static_cast<uint32_t>(row);
      area[word + 1] = static_cast<uint32_t>(row >> 32);
    };
    const int64_t whole = tau_end / 8;
    for (int r = 0; r < tau_end % 8; ++r) put_row(1, r, rows[8 * whole + r]);
    for (int s = 0; s < kVitStates; ++s) {
      const int bit = 12 * s;
      area[20 + bit / 32] |= pm[s] << (bit % 32);
      if (bit % 32 > 20) area[20 + bit / 32 + 1] |= pm[s] >> (32 - bit % 32);
    }
    const int slots = (kept - static_cast<int>(tau_end % 8)) / 8;
    for (int i = 0; i < slots; ++i) {
      const int64_t w = whole - 1 - i;
      for (int r = 0; r < 8; ++r) put_row(11 + 4 * i, r, rows[8 * w + r]);
    }
    for (int w = 0; w < kStateWords; ++w) out_bank.word[s0 + w] = area[w];
  }

  result.status = kCplDone;
  result.result[0] = static_cast<uint32_t>(bits_out);
  result.result[1] = static_cast<uint32_t>(end_state) |
                     static_cast<uint32_t>(last ? 0 : words_out) << 6 |
                     static_cast<uint32_t>(tau_end & 0xffff) << 16;
  return result;
}

}  // namespace ak
