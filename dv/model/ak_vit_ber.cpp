// =============================================================================
// ak_vit_ber.cpp : Viterbi truncation loss against whole-block traceback
// =============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "ak_model.h"

namespace {

// =============================================================================
// Settings
// =============================================================================

constexpr uint32_t kG0        = 0x5B;
constexpr uint32_t kG1        = 0x79;
constexpr int      kSteps     = 2000;
constexpr int      kTail      = 6;
constexpr double   kScale     = 8.0;
constexpr double   kTarget    = 1e-4;
constexpr double   kMarginDb  = 0.15;
constexpr int      kMinErrors = 100;
constexpr int      kBatch     = 200;
constexpr int64_t  kMaxBits   = 60000000;
constexpr double   kStepDb    = 0.25;
constexpr int      kMaxPoints = 12;
constexpr int      kInBank    = 0;
constexpr int      kOutBank   = 1;

struct Rate {
  const char *name;
  int         period;
  uint32_t    keep0;
  uint32_t    keep1;
  double      start_db;
};

// Each sweep starts where both decoders are well above the target BER
const Rate kRates[] = {
    {"1/2", 1, 0x01, 0x01, 2.00},
    {"2/3", 2, 0x03, 0x01, 2.75},
    {"3/4", 3, 0x03, 0x05, 3.25},
    {"5/6", 5, 0x0B, 0x15, 3.75},
};

struct Count {
  int64_t bits    = 0;
  int64_t sliding = 0;
  int64_t whole   = 0;
  bool    failed  = false;
};

int parity(uint32_t value) { return __builtin_popcount(value) & 1; }

uint64_t fnv(const std::string &text) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : text) hash = (hash ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return hash;
}

// =============================================================================
// Encoder, channel and reference decoder
// =============================================================================

// Register {u_t .. u_t-6} with the newest bit on top, state = its low six bits
std::vector<int> encode_punctured(const std::vector<int> &bits, const Rate &rate) {
  std::vector<int> kept;
  uint32_t state = 0;
  for (size_t t = 0; t < bits.size(); ++t) {
    const uint32_t reg = static_cast<uint32_t>(bits[t]) << 6 | state;
    const int phase = static_cast<int>(t % rate.period);
    if (rate.keep0 >> phase & 1) kept.push_back(parity(reg & kG0));
    if (rate.keep1 >> phase & 1) kept.push_back(parity(reg & kG1));
    state = reg >> 1;
  }
  return kept;
}

// Same branch metrics and compare as the design, traceback from state 0 at
// the block end only
std::vector<int> decode_whole(const std::vector<int> &soft, const Rate &rate) {
  std::vector<uint64_t> rows(kSteps);
  int32_t pm[64];
  for (int s = 0; s < 64; ++s) pm[s] = s == 0 ? 0 : -1024;
  size_t next = 0;
  for (int t = 0; t < kSteps; ++t) {
    const int phase = t % rate.period;
    const int y0 = (rate.keep0 >> phase & 1) ? soft[next++] : 0;
    const int y1 = (rate.keep1 >> phase & 1) ? soft[next++] : 0;
    int32_t fresh[64];
    uint64_t row = 0;
    for (int s = 0; s < 64; ++s) {
      int32_t candidate[2];
      for (int b = 0; b < 2; ++b) {
        const uint32_t reg = static_cast<uint32_t>(s) << 1 | static_cast<uint32_t>(b);
        const int metric = (parity(reg & kG0) ? -y0 : y0) + (parity(reg & kG1) ? -y1 : y1);
        candidate[b] = pm[((s & 31) << 1) | b] + metric;
      }
      const int winner = candidate[1] > candidate[0] ? 1 : 0;
      fresh[s] = candidate[winner];
      row |= static_cast<uint64_t>(winner) << s;
    }
    std::memcpy(pm, fresh, sizeof pm);
    rows[t] = row;
  }
  std::vector<int> bits(kSteps);
  int state = 0;
  for (int t = kSteps - 1; t >= 0; --t) {
    bits[t] = (state >> 5) & 1;
    state = ((state & 31) << 1) | static_cast<int>((rows[t] >> state) & 1);
  }
  return bits;
}

// =============================================================================
// One block through the model and the reference
// =============================================================================

bool run_block(ak::Model &model, const Rate &rate, double ebn0_db, uint64_t seed, Count &count) {
  std::mt19937_64 engine(seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  const double code_rate = static_cast<double>(rate.period) /
                           (__builtin_popcount(rate.keep0) + __builtin_popcount(rate.keep1));
  const double sigma = std::sqrt(1.0 / (2.0 * code_rate * std::pow(10.0, ebn0_db / 10.0)));

  std::vector<int> bits(kSteps, 0);
  for (int t = 0; t < kSteps - kTail; ++t) bits[t] = static_cast<int>(engine() & 1);
  const std::vector<int> coded = encode_punctured(bits, rate);
  std::vector<int> soft(coded.size());
  for (size_t k = 0; k < coded.size(); ++k) {
    const double y = (1 - 2 * coded[k]) + sigma * normal(engine);
    soft[k] = static_cast<int>(std::max(-31.0, std::min(31.0, std::nearbyint(y * kScale))));
  }

  // soft values four to a word, one per byte
  const int in_words = static_cast<int>((soft.size() + 3) / 4);
  for (int w = 0; w < in_words; ++w) {
    uint32_t word = 0;
    for (int b = 0; b < 4; ++b) {
      const size_t k = 4 * static_cast<size_t>(w) + b;
      if (k < soft.size()) word |= (static_cast<uint32_t>(soft[k]) & 0x3f) << (8 * b);
    }
    model.write_word(ak::kBankBase + ak::kBankBytes * kInBank + 4 * w, word);
  }
  const int out_words = (kSteps + 31) / 32;

  ak::Job job;
  job.unit = 3;
  job.op = 1;
  job.desc_mask = 0x3;
  job.desc[0][0] = static_cast<uint32_t>(in_words & 0x7ff) << 21;
  job.desc[0][1] = 1023u << 10 | static_cast<uint32_t>(kInBank) << 20;
  job.desc[1][0] = static_cast<uint32_t>(out_words) << 21;
  job.desc[1][1] = 1023u << 10 | static_cast<uint32_t>(kOutBank) << 20 | 1u << 27;
  job.param[0] = kG0 | kG1 << 8 | 1u << 16 | 1u << 17;
  job.param[1] = kSteps;
  job.param[2] = rate.keep0 | rate.keep1 << 8 | static_cast<uint32_t>(rate.period - 1) << 16;
  const ak::JobResult result = model.run_job(job);
  if (result.status != ak::kCplDone || result.result[0] != static_cast<uint32_t>(kSteps)) {
    std::fprintf(stderr, "ak_vit_ber: model job ended with status %d, %u bits\n", result.status, result.result[0]);
    return false;
  }

  const std::vector<int> whole = decode_whole(soft, rate);
  for (int t = 0; t < kSteps - kTail; ++t) {
    const int decoded = (model.bank_word(kOutBank, t / 32) >> (t % 32)) & 1;
    count.sliding += decoded != bits[t];
    count.whole += whole[t] != bits[t];
  }
  count.bits += kSteps - kTail;
  return true;
}

// Blocks of one point run in batches on two threads until both decoders
// have made enough errors. Block k always takes the same seed, so the count
// does not depend on the threads.
Count run_point(const Rate &rate, double ebn0_db, const std::string &seed_name, int threads) {
  Count total;
  int64_t next_block = 0;
  const uint64_t base = fnv(seed_name + " " + rate.name + " " + std::to_string(std::lround(ebn0_db * 100)));
  while (total.sliding < kMinErrors || total.whole < kMinErrors) {
    if (total.bits >= kMaxBits) {
      total.failed = true;
      break;
    }
    std::vector<Count> part(threads);
    std::vector<std::thread> pool;
    for (int k = 0; k < threads; ++k) {
      pool.emplace_back([&, k] {
        ak::Model model;
        for (int64_t b = next_block + k; b < next_block + kBatch; b += threads) {
          if (!run_block(model, rate, ebn0_db, base + static_cast<uint64_t>(b) * 0x9E3779B97F4A7C15ull, part[k])) {
            part[k].failed = true;
            return;
          }
        }
      });
    }
    for (std::thread &t : pool) t.join();
    next_block += kBatch;
    for (const Count &c : part) {
      total.bits += c.bits;
      total.sliding += c.sliding;
      total.whole += c.whole;
      if (c.failed) {
        total.failed = true;
        return total;
      }
    }
  }
  return total;
}

// Eb/N0 at which a BER curve crosses the target, by log-linear interpolation
// between the last point at or above it and the first point below it
double crossing(const std::vector<double> &db, const std::vector<double> &ber) {
  for (size_t k = 1; k < db.size(); ++k) {
    if (ber[k - 1] >= kTarget && ber[k] < kTarget) {
      const double a = std::log10(ber[k - 1]);
      const double b = std::log10(ber[k]);
      return db[k - 1] + (db[k] - db[k - 1]) * (a - std::log10(kTarget)) / (a - b);
    }
  }
  return NAN;
}

}  // namespace

// =============================================================================
// Sweep
// =============================================================================

int main(int argc, char **argv) {
  std::string seed = "amber";
  std::string only;
  int threads = 2;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--seed" && k + 1 < argc) {
      seed = argv[++k];
    } else if (arg == "--rate" && k + 1 < argc) {
      only = argv[++k];
    } else if (arg == "--threads" && k + 1 < argc) {
      threads = std::max(1, std::atoi(argv[++k]));
    } else {
      std::fprintf(stderr, "usage: ak_vit_ber [--seed NAME] [--rate R] [--threads N]\n");
      return 2;
    }
  }

  int failed = 0;
  int measured = 0;
  std::printf("%5s %6s %11s %9s %9s %11s %11s\n", "rate", "Eb/N0", "bits", "sliding", "whole", "BER sliding",
              "BER whole");
  for (const Rate &rate : kRates) {
    if (!only.empty() && only != rate.name) continue;
    measured++;
    std::vector<double> db;
    std::vector<double> ber_sliding;
    std::vector<double> ber_whole;
    bool point_failed = false;
    for (int k = 0; k < kMaxPoints; ++k) {
      const double ebn0 = rate.start_db + kStepDb * k;
      const Count c = run_point(rate, ebn0, seed, threads);
      std::printf("%5s %6.2f %11lld %9lld %9lld %11.3e %11.3e%s\n", rate.name, ebn0, static_cast<long long>(c.bits),
                  static_cast<long long>(c.sliding), static_cast<long long>(c.whole),
                  static_cast<double>(c.sliding) / std::max<int64_t>(c.bits, 1),
                  static_cast<double>(c.whole) / std::max<int64_t>(c.bits, 1),
                  c.failed ? "  fewer than 100 errors or a failed job" : "");
      std::fflush(stdout);
      if (c.failed) {
        point_failed = true;
        break;
      }
      db.push_back(ebn0);
      ber_sliding.push_back(static_cast<double>(c.sliding) / c.bits);
      ber_whole.push_back(static_cast<double>(c.whole) / c.bits);
      if (k == 0 && (ber_sliding[0] < kTarget || ber_whole[0] < kTarget)) break;
      if (ber_sliding.back() < kTarget && ber_whole.back() < kTarget) break;
    }
    const double x_sliding = crossing(db, ber_sliding);
    const double x_whole = crossing(db, ber_whole);
    if (point_failed || std::isnan(x_sliding) || std::isnan(x_whole)) {
      std::printf("%5s: no crossing of %.0e measured, FAIL\n", rate.name, kTarget);
      failed++;
      continue;
    }
    const double loss = x_sliding - x_whole;
    const bool ok = loss <= kMarginDb;
    std::printf("%5s: BER %.0e at %.3f dB sliding, %.3f dB whole block, loss %.3f dB against %.2f dB, %s\n",
                rate.name, kTarget, x_sliding, x_whole, loss, kMarginDb, ok ? "pass" : "FAIL");
    failed += !ok;
  }
  if (measured == 0) {
    std::printf("ak_vit_ber: no rate named %s, FAIL\n", only.c_str());
    return 1;
  }
  std::printf("ak_vit_ber: %s\n", failed ? "FAIL" : "PASS");
  return failed ? 1 : 0;
}
