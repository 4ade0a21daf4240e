// =============================================================================
// ak_model_calu.cpp : complex ALU cluster jobs, bit-exact
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "ak_model.h"

namespace ak {

namespace {

// =============================================================================
// Arithmetic
// =============================================================================

constexpr double kPi = 3.14159265358979323846;

enum CaluOp { kAdd = 1, kSub = 2, kCopy = 3, kMag2 = 4, kMax = 5, kRot = 6, kCordic = 7, kDemap = 8 };

int64_t re_of(uint32_t word) { return static_cast<int16_t>(word & 0xffff); }
int64_t im_of(uint32_t word) { return static_cast<int16_t>(word >> 16); }

uint32_t pack(int64_t re, int64_t im) {
  return (static_cast<uint32_t>(re) & 0xffff) | (static_cast<uint32_t>(im) & 0xffff) << 16;
}

// Round half up after a right shift of k
int64_t rnd(int64_t y, int k) {
  if (k == 0) return y;
  return (y + (int64_t(1) << (k - 1))) >> k;
}

struct Clamp {
  uint32_t events = 0;

  int64_t sat(int64_t y, int64_t lo, int64_t hi) {
    if (y < lo) {
      events++;
      return lo;
    }
    if (y > hi) {
      events++;
      return hi;
    }
    return y;
  }

  int64_t sat16(int64_t y) { return sat(y, -32768, 32767); }
  uint32_t count() const { return std::min<uint32_t>(events, 0xffff); }
};

int sine_entry(int i) { return static_cast<int>(std::lround(32767.0 * std::sin(kPi * (2 * i + 1) / 1024.0))); }

const int *sine_table() {
  static int table[256];
  static bool made = false;
  if (!made) {
    for (int i = 0; i < 256; ++i) table[i] = sine_entry(i);
    made = true;
  }
  return table;
}

constexpr int64_t kAlpha[16] = {524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215,
                                2608,   1304,   652,    326,   163,   81,    41,    20};

}  // namespace

// =============================================================================
// Complex ALU cluster
// =============================================================================

JobResult Model::run_calu(const Job &job) {
  JobResult result;
  const Descriptor a = Descriptor::decode(job.desc[0][0], job.desc[0][1]);
  const Descriptor b = Descriptor::decode(job.desc[1][0], job.desc[1][1]);
  const Descriptor d = Descriptor::decode(job.desc[2][0], job.desc[2][1]);
  const uint32_t p0 = job.param[0];
  const int k = (p0 >> 8) & 31;
  const int mod = p0 & 7;
  const bool weight = (p0 >> 3) & 1;
  Clamp clamp;

  auto refused = [&result] {
    result.status = kCplRefused;
    return result;
  };
  auto bounds = [&result] {
    result.status = kCplBounds;
    result.result[0] = 0;
    result.result[1] = 0;
    return result;
  };

  // configuration check
  static const int kBitsPerSymbol[5] = {1, 2, 4, 6, 8};
  unsigned wanted = 0;
  switch (job.op) {
    case kAdd: case kSub: wanted = 0x7; break;
    case kCopy: case kMag2: case kRot: case kCordic: wanted = 0x5; break;
    case kMax: wanted = 0x1; break;
    // ak_calu.rst 3.2 and 5.1: DEMAP names B exactly when weight is set
    case kDemap: wanted = weight ? 0x7 : 0x5; break;
    default: return refused();
  }
  if (job.desc_mask != wanted) return refused();
  const int n = a.count;
  if (a.dir != 0) return refused();
  if ((wanted & 2) && (b.dir != 0 || b.count != n)) return refused();
  if (wanted & 4) {
    if (d.dir != 1) return refused();
    if (job.op == kDemap) {
      if (mod > 4) return refused();
      if (d.count != (n * kBitsPerSymbol[mod] + 3) / 4) return refused();
    } else if (d.count != n) {
      return refused();
    }
  }

  // operand streams
  auto read = [this](const Descriptor &desc, std::vector<uint32_t> &data) {
    std::vector<int> addr;
    const int fault = address_stream(desc, addr);
    data.clear();
    for (int e : addr) data.push_back(banks_[desc.bank].word[e]);
    return fault < 0;
  };
  std::vector<uint32_t> va;
  std::vector<uint32_t> vb;
  if (!read(a, va)) return bounds();
  if ((wanted & 2) && !read(b, vb)) return bounds();

  std::vector<uint32_t> out;
  switch (job.op) {
    case kAdd:
    case kSub: {
      const int sign = job.op == kAdd ? 1 : -1;
      for (int e = 0; e < n; ++e) {
        out.push_back(pack(clamp.sat16(re_of(va[e]) + sign * re_of(vb[e])),
                           clamp.sat16(im_of(va[e]) + sign * im_of(vb[e]))));
      }
      break;
    }

    case kCopy:
      out = va;
      break;

    case kMag2:
      for (int e = 0; e < n; ++e) {
        const int64_t power = re_of(va[e]) * re_of(va[e]) + im_of(va[e]) * im_of(va[e]);
        out.push_back(pack(clamp.sat(rnd(power, k), 0, 32767), 0));
      }
      break;

    case kMax: {
      const bool real_key = p0 & 1;
      int64_t best = 0;
      int index = 0;
      for (int e = 0; e < n; ++e) {
        const int64_t key = real_key ? re_of(va[e]) : re_of(va[e]) * re_of(va[e]) + im_of(va[e]) * im_of(va[e]);
        if (e == 0 || key > best) {
          best = key;
          index = e;
        }
      }
      result.result[0] = static_cast<uint32_t>(best);
      result.result[1] = static_cast<uint32_t>(index);
      result.status = kCplDone;
      return result;
    }

    case kRot: {
      const uint32_t f = job.param[1];
      const uint32_t phi0 = job.param[2];
      const int *table = sine_table();
      for (int e = 0; e < n; ++e) {
        const uint32_t phi = phi0 + static_cast<uint32_t>(e) * f;
        const int p = phi >> 22;
        const int q = p >> 8;
        const int i = p & 255;
        int64_t s = 0;
        int64_t c = 0;
        switch (q) {
          case 0: s = table[i]; c = table[255 - i]; break;
          case 1: s = table[255 - i]; c = -table[i]; break;
          case 2: s = -table[i]; c = -table[255 - i]; break;
          default: s = -table[255 - i]; c = table[i]; break;
        }
        const int64_t xr = re_of(va[e]);
        const int64_t xi = im_of(va[e]);
        out.push_back(pack(clamp.sat16(rnd(xr * c - xi * s, 15)), clamp.sat16(rnd(xr * s + xi * c, 15))));
      }
      result.result[0] = phi0 + static_cast<uint32_t>(n) * f;
      break;
    }

    case kCordic:
      for (int e = 0; e < n; ++e) {
        int64_t x = 256 * re_of(va[e]);
        int64_t y = 256 * im_of(va[e]);
        int64_t z = 0;
        if (x < 0 && y >= 0) {
          const int64_t t = x;
          x = y;
          y = -t;
          z = 1 << 20;
        } else if (x < 0 && y < 0) {
          const int64_t t = x;
          x = -y;
          y = t;
          z = -(1 << 20);
        }
        for (int i = 0; i < 16; ++i) {
          const int64_t xs = x >> i;
          const int64_t ys = y >> i;
          if (y >= 0) {
            x += ys;
            y -= xs;
            z += kAlpha[i];
          } else {
            x -= ys;
            y += xs;
            z -= kAlpha[i];
          }
        }
        const int64_t magnitude = clamp.sat(rnd(x * 19898, 23), 0, 32767);
        const int64_t angle = static_cast<int16_t>(static_cast<uint16_t>(rnd(z, 6) & 0xffff));
        out.push_back(pack(magnitude, angle));
      }
      break;

    default: {
      const int bits = kBitsPerSymbol[mod];
      const int per_axis = mod == 0 ? 1 : bits / 2;
      const int64_t spacing = job.param[1] & 0xffff;
      const int64_t scale = job.param[1] >> 16;
      std::vector<uint8_t> llr;
      for (int e = 0; e < n; ++e) {
        const int64_t g = weight ? (vb[e] & 0xffff) : scale;
        const int axes = mod == 0 ? 1 : 2;
        for (int axis = 0; axis < axes; ++axis) {
          const int64_t v = axis == 0 ? re_of(va[e]) : im_of(va[e]);
          int64_t folded = g * v;
          for (int j = 0; j < per_axis; ++j) {
            if (j > 0) folded = g * spacing * (int64_t(1) << (per_axis - j)) - std::llabs(folded);
            const int64_t value = clamp.sat(rnd(folded, k), -31, 31);
            llr.push_back(static_cast<uint8_t>(value & 0xff));
          }
        }
      }
      out.assign((llr.size() + 3) / 4, 0);
      for (size_t byte = 0; byte < llr.size(); ++byte) {
        out[byte / 4] |= static_cast<uint32_t>(llr[byte]) << (8 * (byte % 4));
      }
      break;
    }
  }

  // result stream up to its first fault
  std::vector<int> addr;
  const int fault = address_stream(d, addr);
  const size_t written = std::min(addr.size(), out.size());
  for (size_t e = 0; e < written; ++e) banks_[d.bank].word[addr[e]] = out[e];
  if (fault >= 0 && static_cast<size_t>(fault) < out.size()) return bounds();

  result.result[1] = clamp.count();
  result.status = clamp.events ? kCplSaturated : kCplDone;
  return result;
}

}  // namespace ak
