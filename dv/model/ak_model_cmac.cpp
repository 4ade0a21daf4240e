// =============================================================================
// ak_model_cmac.cpp : MAC cluster jobs, bit-exact
// =============================================================================

#include <algorithm>
#include <cmath>

#include "ak_model.h"

namespace ak {

namespace {

// =============================================================================
// Arithmetic
// =============================================================================

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
};

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int64_t kAcc40Max = (int64_t(1) << 39) - 1;
constexpr int64_t kAcc40Min = -(int64_t(1) << 39);

Complex unpack(uint32_t word) {
  return {static_cast<int16_t>(word & 0xffff), static_cast<int16_t>(word >> 16)};
}

uint32_t pack(int64_t re, int64_t im) {
  return (static_cast<uint32_t>(re) & 0xffff) | (static_cast<uint32_t>(im) & 0xffff) << 16;
}

Complex multiply(Complex a, Complex b, bool conj) {
  if (conj) return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
  return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

// Round half to even after a right shift of k
int64_t round_shift(int64_t y, int k) {
  if (k == 0) return y;
  const int64_t q = y >> k;
  const int64_t r = y - (q << k);
  const int64_t half = int64_t(1) << (k - 1);
  if (r > half || (r == half && (q & 1))) return q + 1;
  return q;
}

struct Saturation {
  uint32_t events = 0;

  int64_t sat16(int64_t value) {
    if (value > 32767) {
      events++;
      return 32767;
    }
    if (value < -32768) {
      events++;
      return -32768;
    }
    return value;
  }

  int64_t sat40(int64_t value) {
    if (value > kAcc40Max) {
      events++;
      return kAcc40Max;
    }
    if (value < kAcc40Min) {
      events++;
      return kAcc40Min;
    }
    return value;
  }

  void accumulate(Complex &acc, Complex value) {
    acc.re = sat40(acc.re + value.re);
    acc.im = sat40(acc.im + value.im);
  }

  uint32_t output(Complex value, int shift) {
    return pack(sat16(round_shift(value.re, shift)), sat16(round_shift(value.im, shift)));
  }

  uint32_t count() const { return std::min<uint32_t>(events, 0xffff); }
};

int headroom16(int value) {
  const int sign = (value >> 15) & 1;
  int same = 0;
  for (int bit = 15; bit >= 0 && (((value >> bit) & 1) == sign); --bit) same++;
  return same - 1;
}

int block_headroom(const std::vector<uint32_t> &words) {
  int h = 15;
  for (uint32_t w : words) {
    h = std::min(h, headroom16(static_cast<int16_t>(w & 0xffff)));
    h = std::min(h, headroom16(static_cast<int16_t>(w >> 16)));
  }
  return h;
}

// Q2.14 twiddle T(e), conjugated for the inverse transform
Complex twiddle(int e, bool inverse) {
  const int q = (e >> 8) & 3;
  const int t = e & 255;
  const int64_t c = std::llround(16384.0 * std::cos(kTwoPi * t / 1024.0));
  const int64_t s = std::llround(16384.0 * std::sin(kTwoPi * t / 1024.0));
  Complex w;
  switch (q) {
    case 0: w = {c, -s}; break;
    case 1: w = {-s, -c}; break;
    case 2: w = {-c, s}; break;
    default: w = {s, c}; break;
  }
  if (inverse) w.im = -w.im;
  return w;
}

// Rules of the configuration check, one op at a time. ak_cmac.rst 3.4 names
// the FFT steps by p and r only; the S field is taken as the job's own S.
bool cmac_config_ok(const Job &job, const Descriptor &a, const Descriptor &b, const Descriptor &d) {
  const uint32_t param = job.param[0];
  switch (job.op) {
    case 0x01: {
      const int stages = (param & 3) + 2;
      const int n = 1 << (2 * stages);
      const bool scan = (param >> 3) & 1;
      const bool a_mode = scan ? a.mode == kModeLinear : (a.mode == kModeFft && a.step == (stages | 1 << 6));
      return job.desc_mask == 0x3 && a.dir == 0 && a.count == n && a.base % n == 0 && a_mode && b.dir == 1 &&
             b.mode == kModeFft && b.step == stages && b.count == n && b.base % n == 0;
    }
    case 0x02:
      return job.desc_mask == 0x3 && a.dir == 0 && b.dir == 0 && b.count >= a.count;
    case 0x03:
      return job.desc_mask == 0x7 && a.dir == 0 && a.mode == kModeLinear && b.dir == 0 && d.dir == 1 &&
             a.count == b.count;
    case 0x04: {
      const int sum = (param >> 6) & 3;
      const int group = sum == 0 ? 1 : 2 * sum;
      return job.desc_mask == 0x7 && a.dir == 0 && b.dir == 0 && d.dir == 1 && b.count >= a.count && sum != 3 &&
             a.count % group == 0 && d.count == a.count / group;
    }
    case 0x05:
      return job.desc_mask == 0x7 && a.dir == 0 && b.dir == 0 && d.dir == 1 && b.count == 16 && d.count == a.count;
    default:
      return false;
  }
}

}  // namespace

// =============================================================================
// Job dispatch
// =============================================================================

JobResult Model::run_job(const Job &job) {
  if (job.unit == 0 || job.unit == 1) return run_cmac(job);
  if (job.unit == 2) return run_calu(job);
  if (job.unit == 3) return run_vit(job);
  if (job.unit == 4) return run_bit(job);
  if (job.unit == 5) return run_dma(job);
  JobResult result;
  result.modelled = false;
  return result;
}

// =============================================================================
// MAC cluster
// =============================================================================

JobResult Model::run_cmac(const Job &job) {
  JobResult result;
  const Descriptor issued_a = Descriptor::decode(job.desc[0][0], job.desc[0][1]);
  const Descriptor issued_b = Descriptor::decode(job.desc[1][0], job.desc[1][1]);
  const Descriptor issued_d = Descriptor::decode(job.desc[2][0], job.desc[2][1]);
  const uint32_t param = job.param[0];
  const int shift = param & 31;
  const bool conj = (param >> 5) & 1;
  Saturation sat;

  auto bounds = [&result] {
    result.status = kCplBounds;
    result.result[0] = 0;
    result.result[1] = 0;
    return result;
  };

  // configuration check
  if (!cmac_config_ok(job, issued_a, issued_b, issued_d)) {
    result.status = kCplRefused;
    return result;
  }

  // Elements of a read stream, zero past its count
  auto read = [this](const Descriptor &d, std::vector<uint32_t> &data) {
    std::vector<int> addr;
    const int fault = address_stream(d, addr);
    data.clear();
    for (int a : addr) data.push_back(banks_[d.bank].word[a]);
    return fault < 0;
  };

  // Writes the element values of a write stream up to its first fault
  auto write = [this](const Descriptor &d, const std::vector<uint32_t> &data, const std::vector<bool> &valid) {
    std::vector<int> addr;
    const int fault = address_stream(d, addr);
    const size_t n = std::min(addr.size(), data.size());
    for (size_t e = 0; e < n; ++e) {
      if (valid[e]) banks_[d.bank].word[addr[e]] = data[e];
    }
    return fault < 0 || static_cast<size_t>(fault) >= data.size();
  };

  switch (job.op) {
    // -------------------------------------------------------------------------
    // FFT
    // -------------------------------------------------------------------------
    case 0x01: {
      const int stages = (param & 3) + 2;
      const int n = 1 << (2 * stages);
      const bool inverse = (param >> 2) & 1;
      const bool scan = (param >> 3) & 1;
      int headroom = (param >> 4) & 15;
      int exponent = 0;

      auto reloaded = [&](const Descriptor &issued, int digit, int reverse, int dir) {
        Descriptor d = issued;
        d.count = n;
        d.mode = kModeFft;
        d.step = stages | digit << 3 | reverse << 6;
        d.dir = dir;
        return d;
      };

      std::vector<uint32_t> data;
      if (scan) {
        if (!read(issued_a, data)) return bounds();
        headroom = block_headroom(data);
      }

      std::vector<uint32_t> out;
      for (int s = 0; s < stages; ++s) {
        Descriptor src;
        Descriptor dst;
        if (s == 0) {
          src = scan ? reloaded(issued_a, 0, 1, 0) : issued_a;
          dst = issued_b;
        } else if (s & 1) {
          src = reloaded(issued_b, s, 0, 0);
          dst = reloaded(issued_a, s, 0, 1);
        } else {
          src = reloaded(issued_a, s, 0, 0);
          dst = reloaded(issued_b, s, 0, 1);
        }
        if (!read(src, data)) return bounds();

        const int k = 17 - headroom;
        const int span = 1 << (2 * s);
        out.assign(data.size(), 0);
        for (size_t beat = 0; beat * 4 < data.size(); ++beat) {
          const int j = static_cast<int>(beat) % span;
          Complex z[4];
          for (int m = 0; m < 4; ++m) {
            const size_t e = beat * 4 + m;
            const Complex x = e < data.size() ? unpack(data[e]) : Complex();
            const int index = (m * j * (1 << (2 * (4 - s)))) % 1024;
            z[m] = multiply(x, twiddle(index, inverse), false);
          }
          const Complex s02{z[0].re + z[2].re, z[0].im + z[2].im};
          const Complex d02{z[0].re - z[2].re, z[0].im - z[2].im};
          const Complex s13{z[1].re + z[3].re, z[1].im + z[3].im};
          const Complex d13{z[1].re - z[3].re, z[1].im - z[3].im};
          Complex y[4];
          y[0] = {s02.re + s13.re, s02.im + s13.im};
          y[2] = {s02.re - s13.re, s02.im - s13.im};
          y[1] = {d02.re + d13.im, d02.im - d13.re};
          y[3] = {d02.re - d13.im, d02.im + d13.re};
          if (inverse) std::swap(y[1], y[3]);
          for (int m = 0; m < 4; ++m) {
            const size_t e = beat * 4 + m;
            if (e < out.size()) out[e] = sat.output(y[m], k);
          }
        }
        exponent += 3 - headroom;
        if (!write(dst, out, std::vector<bool>(out.size(), true))) return bounds();
        headroom = block_headroom(out);
      }

      result.result[0] = static_cast<uint32_t>(exponent);
      result.result[1] = sat.count() | static_cast<uint32_t>(headroom) << 16 | static_cast<uint32_t>(stages & 1) << 20;
      break;
    }

    // -------------------------------------------------------------------------
    // DOT
    // -------------------------------------------------------------------------
    case 0x02: {
      std::vector<uint32_t> a;
      std::vector<uint32_t> b;
      if (!read(issued_a, a) || !read(issued_b, b)) return bounds();
      Complex acc;
      for (size_t beat = 0; beat * 4 < a.size(); ++beat) {
        Complex sum;
        for (size_t e = beat * 4; e < beat * 4 + 4 && e < a.size(); ++e) {
          const Complex p = multiply(unpack(a[e]), e < b.size() ? unpack(b[e]) : Complex(), conj);
          sum.re += p.re;
          sum.im += p.im;
        }
        sat.accumulate(acc, sum);
      }
      result.result[0] = sat.output(acc, shift);
      result.result[1] = sat.count();
      break;
    }

    // -------------------------------------------------------------------------
    // CORR
    // -------------------------------------------------------------------------
    case 0x03: {
      std::vector<uint32_t> taps;
      if (!read(issued_b, taps)) return bounds();
      const int lags = issued_d.count;
      std::vector<uint32_t> out(lags, 0);
      std::vector<uint32_t> a;
      for (int lag = 0; lag < lags; ++lag) {
        Descriptor src = issued_a;
        if (lag > 0) {
          src.base = (issued_a.base + lag) % kBankWords;
          src.count = issued_b.count;
          src.mode = kModeLinear;
          src.dir = 0;
        }
        if (!read(src, a)) return bounds();
        Complex acc;
        for (size_t beat = 0; beat * 4 < a.size(); ++beat) {
          Complex sum;
          for (size_t e = beat * 4; e < beat * 4 + 4 && e < a.size(); ++e) {
            const Complex p = multiply(unpack(a[e]), e < taps.size() ? unpack(taps[e]) : Complex(), conj);
            sum.re += p.re;
            sum.im += p.im;
          }
          sat.accumulate(acc, sum);
        }
        out[lag] = sat.output(acc, shift);
      }
      if (!write(issued_d, out, std::vector<bool>(out.size(), true))) return bounds();
      result.result[1] = sat.count();
      break;
    }

    // -------------------------------------------------------------------------
    // VMUL
    // -------------------------------------------------------------------------
    case 0x04: {
      std::vector<uint32_t> a;
      std::vector<uint32_t> b;
      if (!read(issued_a, a) || !read(issued_b, b)) return bounds();
      const int sum = (param >> 6) & 3;
      std::vector<uint32_t> out;
      if (sum == 0) {
        out.assign(a.size(), 0);
        for (size_t e = 0; e < a.size(); ++e) {
          out[e] = sat.output(multiply(unpack(a[e]), e < b.size() ? unpack(b[e]) : Complex(), conj), shift);
        }
      } else {
        // lane sums: element e travels in lane e mod 4 and its A operand is
        // shifted right by that lane's align field first
        const size_t group = 2 * static_cast<size_t>(sum);
        out.assign(a.size() / group, 0);
        for (size_t k = 0; k < out.size(); ++k) {
          Complex total;
          for (size_t i = 0; i < group; ++i) {
            const size_t e = group * k + i;
            const int align = (job.param[1] >> (4 * (e % 4))) & 15;
            Complex x = unpack(a[e]);
            x.re >>= align;
            x.im >>= align;
            const Complex p = multiply(x, e < b.size() ? unpack(b[e]) : Complex(), conj);
            total.re += p.re;
            total.im += p.im;
          }
          out[k] = sat.output(total, shift);
        }
      }
      if (!write(issued_d, out, std::vector<bool>(out.size(), true))) return bounds();
      result.result[1] = sat.count();
      break;
    }

    // -------------------------------------------------------------------------
    // MATVEC
    // -------------------------------------------------------------------------
    case 0x05: {
      const int rows = ((param >> 8) & 3) + 1;
      const int cols = ((param >> 10) & 3) + 1;
      std::vector<uint32_t> matrix;
      std::vector<uint32_t> a;
      if (!read(issued_b, matrix)) return bounds();
      matrix.resize(16, 0);
      if (!read(issued_a, a)) return bounds();
      const size_t vectors = (a.size() + 3) / 4;
      std::vector<uint32_t> out(vectors * 4, 0);
      for (size_t v = 0; v < vectors; ++v) {
        for (int r = 0; r < rows; ++r) {
          Complex acc;
          for (int c = 0; c < cols; ++c) {
            const size_t e = v * 4 + c;
            const Complex x = e < a.size() ? unpack(a[e]) : Complex();
            sat.accumulate(acc, multiply(unpack(matrix[4 * r + c]), x, false));
          }
          out[v * 4 + r] = sat.output(acc, shift);
        }
      }
      if (!write(issued_d, out, std::vector<bool>(out.size(), true))) return bounds();
      result.result[1] = sat.count();
      break;
    }

    default:
      result.status = kCplRefused;
      return result;
  }

  result.status = sat.events ? kCplSaturated : kCplDone;
  return result;
}

}  // namespace ak
