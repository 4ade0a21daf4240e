// =============================================================================
// ak_model_dma.cpp : DMA descriptors and system memory
// =============================================================================

#include <algorithm>

#include "ak_model.h"

namespace ak {

// =============================================================================
// System memory
// =============================================================================

void Model::sysmem_clear() {
  sysmem_.clear();
  sysmem_regions_.clear();
  sysmem_errors_.clear();
}

uint32_t Model::sysmem_read(uint32_t addr) const {
  const auto it = sysmem_.find(addr & ~3u);
  return it == sysmem_.end() ? 0 : it->second;
}

// A beat outside every declared region answers DECERR, and a beat marked
// with sysmem_error SLVERR
bool Model::sysmem_ok(uint32_t beat) const {
  if (sysmem_errors_.count(beat & ~15u)) return false;
  if (sysmem_regions_.empty()) return true;
  for (const auto &region : sysmem_regions_) {
    if (beat >= region.first && static_cast<uint64_t>(beat) + 16 <= static_cast<uint64_t>(region.first) + region.second) {
      return true;
    }
  }
  return false;
}

// =============================================================================
// MOVE
// =============================================================================

JobResult Model::run_dma(const Job &job) {
  JobResult result;
  const Descriptor d = Descriptor::decode(job.desc[0][0], job.desc[0][1]);
  const uint32_t base = job.param[0];
  const int64_t count = d.count;

  // configuration check
  if (job.op != 0x00 || job.desc_mask != 0x1 || (base & 15) != 0 ||
      static_cast<uint64_t>(base) + 4 * static_cast<uint64_t>(count) > (uint64_t(1) << 32)) {
    result.status = kCplRefused;
    return result;
  }

  std::vector<int> addr;
  const int fault = address_stream(d, addr);

  // the first beat that answers with an error stops the descriptor
  const int64_t beats = (count + 3) / 4;
  int64_t first_error = beats;
  for (int64_t k = 0; k < beats; ++k) {
    if (!sysmem_ok(base + 16 * static_cast<uint32_t>(k))) {
      first_error = k;
      break;
    }
  }

  // ak_dma.rst 5.6: elements of the beats before an error response are
  // moved, because responses on one ID come back in order
  const int64_t moved = std::min<int64_t>(static_cast<int64_t>(addr.size()), 4 * first_error);
  for (int64_t e = 0; e < moved; ++e) {
    const uint32_t system = base + 4 * static_cast<uint32_t>(e);
    if (d.dir) banks_[d.bank].word[addr[e]] = sysmem_read(system);
    else sysmem_[system] = banks_[d.bank].word[addr[e]];
  }

  if (fault >= 0 && fault / 4 <= first_error) {
    result.status = kCplBounds;
    return result;
  }
  if (first_error < beats) {
    result.status = kCplAborted;
    result.abort_request = true;
    return result;
  }
  result.status = kCplDone;
  result.result[0] = static_cast<uint32_t>(count);
  return result;
}

}  // namespace ak
