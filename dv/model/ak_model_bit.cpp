// =============================================================================
// ak_model_bit.cpp : bit accelerator jobs, bit-exact
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

namespace {

enum BitOp { kDeintRc = 1, kDeintTab = 2, kDescramble = 3, kCrc = 4, kPack = 5, kUnpack = 6 };

enum BitCheck { kCheckOp = 1, kCheckDesc = 2, kCheckDir = 4, kCheckCount = 8, kCheckParam = 16 };

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

int llr_of(const std::vector<uint32_t> &words, int64_t i) {
  const int raw = (words[i / 4] >> (8 * (i % 4))) & 0x3f;
  return raw >= 32 ? raw - 64 : raw;
}

int bit_of(const std::vector<uint32_t> &words, int64_t i) { return (words[i / 32] >> (i % 32)) & 1; }

void put_llr(std::vector<uint32_t> &words, int64_t i, int value) {
  words[i / 4] |= (static_cast<uint32_t>(value) & 0xff) << (8 * (i % 4));
}

void put_bit(std::vector<uint32_t> &words, int64_t i, int value) {
  if (value & 1) words[i / 32] |= 1u << (i % 32);
}

}  // namespace

// =============================================================================
// Bit accelerator
// =============================================================================

JobResult Model::run_bit(const Job &job) {
  JobResult result;
  const Descriptor in = Descriptor::decode(job.desc[0][0], job.desc[0][1]);
  const Descriptor out = Descriptor::decode(job.desc[1][0], job.desc[1][1]);
  const Descriptor table = Descriptor::decode(job.desc[2][0], job.desc[2][1]);
  const uint32_t p0 = job.param[0];

  // slots used and the word count of each, from the job's length
  unsigned used = 0;
  int64_t count[3] = {0, 0, 0};
  bool param_bad = false;
  int64_t length = 0;
  switch (job.op) {
    case kDeintRc: {
      const int64_t rows = p0 & 0x7ff;
      const int64_t cols = (p0 >> 11) & 0x7ff;
      const int64_t size = int64_t(1) << ((p0 >> 22) & 3);
      length = rows * cols * size;
      used = 0x3;
      count[0] = count[1] = ceil_div(length, 4);
      param_bad = rows == 0 || cols == 0 || length > 2048 || ceil_div(rows * size, 16) * cols > 128;
      break;
    }
    case kDeintTab:
      length = p0 & 0xfff;
      used = 0x7;
      count[0] = count[1] = ceil_div(length, 4);
      count[2] = ceil_div(length, 2);
      param_bad = length == 0 || length > 2048;
      break;
    case kDescramble: {
      length = p0 & 0xffff;
      used = 0x3;
      count[0] = count[1] = ceil_div(length, 32);
      const uint32_t poly = job.param[1];
      const int degree = poly ? 32 - __builtin_clz(poly) : 0;
      param_bad = length == 0 || length > 32768 || poly == 0 || ((p0 >> 16 & 1) && length < degree);
      break;
    }
    case kCrc: {
      length = p0 & 0xffff;
      const int width = (p0 >> 16) & 0x3f;
      const bool refin = (p0 >> 22) & 1;
      used = 0x1;
      count[0] = ceil_div(length + width, 32);
      param_bad = length == 0 || length > 32768 || width == 0 || width > 32 || (!refin && length % 8 != 0);
      break;
    }
    case kPack:
      length = p0 & 0xffff;
      used = 0x3;
      count[0] = ceil_div(length, 4);
      count[1] = ceil_div(length, 32);
      param_bad = length == 0 || length > 4096;
      break;
    case kUnpack:
      length = p0 & 0xffff;
      used = 0x3;
      count[0] = ceil_div(length, 32);
      count[1] = ceil_div(length, 4);
      param_bad = length == 0 || length > 4096;
      break;
    default:
      break;
  }

  // configuration checks, each failure one bit of result word 0
  uint32_t failed = 0;
  if (used == 0) {
    failed = kCheckOp;
  } else {
    const Descriptor *slot[3] = {&in, &out, &table};
    if (job.desc_mask != used) failed |= kCheckDesc;
    for (int d = 0; d < 3; ++d) {
      // ak_bit.rst 3.2: direction, like count, is checked on slots that are used and valid
      if (!((used & job.desc_mask) >> d & 1)) continue;
      if (slot[d]->dir != (d == 1 ? 1 : 0)) failed |= kCheckDir;
      if (slot[d]->count != count[d]) failed |= kCheckCount;
    }
    if (param_bad) failed |= kCheckParam;
  }
  if (failed) {
    result.status = kCplRefused;
    result.result[0] = failed;
    return result;
  }

  auto bounds = [&result] {
    result = JobResult();
    result.status = kCplBounds;
    return result;
  };
  auto read = [this](const Descriptor &d, std::vector<uint32_t> &data) {
    std::vector<int> addr;
    const int fault = address_stream(d, addr);
    data.clear();
    for (int a : addr) data.push_back(banks_[d.bank].word[a]);
    return fault < 0;
  };

  std::vector<uint32_t> source;
  std::vector<uint32_t> entries;
  if (!read(in, source)) return bounds();
  if ((used & 4) && !read(table, entries)) return bounds();
  std::vector<uint32_t> product(static_cast<size_t>(count[1]), 0);

  switch (job.op) {
    case kDeintRc: {
      const int64_t rows = p0 & 0x7ff;
      const int64_t cols = (p0 >> 11) & 0x7ff;
      const int64_t size = int64_t(1) << ((p0 >> 22) & 3);
      for (int64_t r = 0; r < rows; ++r) {
        for (int64_t c = 0; c < cols; ++c) {
          for (int64_t e = 0; e < size; ++e) {
            put_llr(product, (r * cols + c) * size + e, llr_of(source, (c * rows + r) * size + e));
          }
        }
      }
      break;
    }

    case kDeintTab: {
      uint32_t outside = 0;
      for (int64_t j = 0; j < length; ++j) {
        const int64_t t = (entries[j / 2] >> (16 * (j % 2))) & 0xffff;
        if (t < length) put_llr(product, j, llr_of(source, t));
        else outside++;
      }
      result.result[0] = outside;
      break;
    }

    case kDescramble: {
      const uint32_t poly = job.param[1];
      const int degree = 32 - __builtin_clz(poly);
      const bool recover = (p0 >> 16) & 1;
      std::vector<int> sequence(static_cast<size_t>(length + degree), 0);
      for (int i = 0; i < degree; ++i) sequence[i] = recover ? bit_of(source, i) : (job.param[2] >> i) & 1;
      for (int64_t i = degree; i < length + degree; ++i) {
        int value = 0;
        for (int k = 1; k <= degree; ++k) {
          if (poly >> (k - 1) & 1) value ^= sequence[i - k];
        }
        sequence[i] = value;
      }
      for (int64_t i = 0; i < length; ++i) put_bit(product, i, bit_of(source, i) ^ sequence[i]);
      for (int i = 0; i < degree; ++i) {
        result.result[0] |= static_cast<uint32_t>(sequence[i]) << i;
        result.result[1] |= static_cast<uint32_t>(sequence[length + i]) << i;
      }
      break;
    }

    case kCrc: {
      const int width = (p0 >> 16) & 0x3f;
      const bool refin = (p0 >> 22) & 1;
      const bool refout = (p0 >> 23) & 1;
      const uint64_t mask = (uint64_t(1) << width) - 1;
      const uint64_t poly = job.param[1] & mask;
      uint64_t reg = job.param[2] & mask;
      for (int64_t k = 0; k < length; ++k) {
        const int64_t i = refin ? k : 8 * (k / 8) + 7 - k % 8;
        const uint64_t feedback = ((reg >> (width - 1)) & 1) ^ static_cast<uint64_t>(bit_of(source, i));
        reg = (reg << 1) & mask;
        if (feedback) reg ^= poly;
      }
      if (refout) {
        uint64_t reflected = 0;
        for (int i = 0; i < width; ++i) reflected |= ((reg >> i) & 1) << (width - 1 - i);
        reg = reflected;
      }
      const uint64_t crc = (reg ^ job.param[3]) & mask;
      uint64_t received = 0;
      for (int i = 0; i < width; ++i) received |= static_cast<uint64_t>(bit_of(source, length + i)) << i;
      result.result[0] = static_cast<uint32_t>(crc);
      result.result[1] = received == crc ? 1 : 0;
      break;
    }

    case kPack: {
      const int select = (p0 >> 16) & 7;
      for (int64_t i = 0; i < length; ++i) put_bit(product, i, (source[i / 4] >> (8 * (i % 4) + select)) & 1);
      break;
    }

    default: {
      const int magnitude = (p0 >> 16) & 31;
      for (int64_t i = 0; i < length; ++i) put_llr(product, i, bit_of(source, i) ? -magnitude : magnitude);
      break;
    }
  }

  // output stream up to its first fault
  if (used & 2) {
    std::vector<int> addr;
    const int fault = address_stream(out, addr);
    for (size_t w = 0; w < addr.size() && w < product.size(); ++w) banks_[out.bank].word[addr[w]] = product[w];
    if (fault >= 0) return bounds();
  }
  result.status = kCplDone;
  return result;
}

}  // namespace ak
