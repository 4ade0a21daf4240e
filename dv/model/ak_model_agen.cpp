// =============================================================================
// ak_model_agen.cpp : bank address generator sequences
// =============================================================================

#include <cstdlib>

#include "ak_model.h"

namespace ak {

namespace {

int reverse_bits(int value, int width) {
  int out = 0;
  for (int i = 0; i < width; ++i) out |= ((value >> i) & 1) << (width - 1 - i);
  return out;
}

int reverse_digits(int value, int digits) {
  int out = 0;
  for (int i = 0; i < digits; ++i) out |= ((value >> (2 * i)) & 3) << (2 * (digits - 1 - i));
  return out;
}

int positive_mod(int value, int modulus) {
  int r = value % modulus;
  return r < 0 ? r + modulus : r;
}

}  // namespace

// =============================================================================
// Descriptor fields
// =============================================================================

Descriptor Descriptor::decode(uint32_t word0, uint32_t word1) {
  Descriptor d;
  d.base = word0 & 0x3ff;
  d.step = (word0 >> 10) & 0x7ff;
  d.count = (word0 >> 21) & 0x7ff;
  if (d.count == 0) d.count = kBankWords;
  d.lo = word1 & 0x3ff;
  d.hi = (word1 >> 10) & 0x3ff;
  d.bank = (word1 >> 20) & 0xf;
  d.mode = (word1 >> 24) & 0x7;
  d.dir = (word1 >> 27) & 0x1;
  return d;
}

uint32_t Descriptor::word0() const {
  return static_cast<uint32_t>(base & 0x3ff) | static_cast<uint32_t>(step & 0x7ff) << 10 |
         static_cast<uint32_t>(count & 0x7ff) << 21;
}

uint32_t Descriptor::word1() const {
  return static_cast<uint32_t>(lo & 0x3ff) | static_cast<uint32_t>(hi & 0x3ff) << 10 |
         static_cast<uint32_t>(bank & 0xf) << 20 | static_cast<uint32_t>(mode & 0x7) << 24 |
         static_cast<uint32_t>(dir & 1) << 27;
}

// =============================================================================
// Address sequence
// =============================================================================

// Fills addr with the addresses of the elements before the lowest faulting
// one and returns that element, or -1 when the whole count is in bounds.
int Model::address_stream(const Descriptor &d, std::vector<int> &addr) const {
  addr.clear();
  const int s = (d.step & 0x400) ? d.step - 0x800 : d.step;
  const Bank &bk = banks_[d.bank];

  // circular window
  if (d.mode == kModeCircular) {
    const int length = positive_mod(d.hi - d.lo, kBankWords) + 1;
    int offset = positive_mod(d.base - d.lo, kBankWords);
    if (offset >= length || 4 * std::abs(s) > length) return 0;
    for (int e = 0; e < d.count; ++e) {
      addr.push_back((d.lo + offset) % kBankWords);
      offset = positive_mod(offset + s, length);
    }
    return -1;
  }

  // mode arguments
  int width = 0;
  int stages = 0;
  int digit = 0;
  int reverse = 0;
  switch (d.mode) {
    case kModeBitRev:
      width = d.step & 0xf;
      if (width < 1 || width > 10) return 0;
      break;
    case kModeDigitRev:
      width = d.step & 0x7;
      if (width < 1 || width > 5) return 0;
      break;
    case kModeFft:
      stages = d.step & 0x7;
      digit = (d.step >> 3) & 0x7;
      reverse = (d.step >> 6) & 0x1;
      if (stages < 1 || stages > 5 || digit > stages - 1) return 0;
      break;
    case 7:
      return 0;
    default:
      break;
  }

  for (int e = 0; e < d.count; ++e) {
    long a = 0;
    switch (d.mode) {
      case kModeLinear:
        a = d.base + e;
        break;
      case kModeStrided:
        a = d.base + static_cast<long>(e) * s;
        break;
      case kModeIndirect: {
        const int table = d.step & 0x3ff;
        if (table + e > kBankWords - 1) return e;
        a = d.base + (bk.word[table + e] & 0xffff);
        break;
      }
      case kModeBitRev: {
        const int span = 1 << width;
        a = d.base + (e - e % span) + reverse_bits(e % span, width);
        break;
      }
      case kModeDigitRev: {
        const int span = 1 << (2 * width);
        a = d.base + (e - e % span) + reverse_digits(e % span, width);
        break;
      }
      default: {
        const int b = e / 4;
        const int m = e % 4;
        const int low = 1 << (2 * digit);
        long g = static_cast<long>(b / low) * (low * 4) + m * low + (b % low);
        if (reverse) {
          const int span = 1 << (2 * stages);
          g = (g - g % span) + reverse_digits(static_cast<int>(g % span), stages);
        }
        a = d.base + g;
        break;
      }
    }
    if (a < 0 || a > kBankWords - 1 || a < d.lo || a > d.hi) return e;
    addr.push_back(static_cast<int>(a));
  }
  return -1;
}

int Model::agen(uint32_t word0, uint32_t word1, std::vector<uint32_t> &addr) const {
  std::vector<int> seq;
  const int fault = address_stream(Descriptor::decode(word0, word1), seq);
  addr.assign(seq.begin(), seq.end());
  return fault < 0 ? static_cast<int>(seq.size()) : -(fault + 1);
}

}  // namespace ak
