// =============================================================================
// ak_model_dpi.cpp : DPI-C entry points of the reference model
// =============================================================================

#include <cstdint>
#include <string>
#include <vector>

#include "ak_model.h"

namespace {

ak::Model &model() {
  static ak::Model instance;
  return instance;
}

std::string &error_text() {
  static std::string text;
  return text;
}

int verdict(int value) {
  error_text() = model().error();
  return value;
}

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Life cycle and options
// -----------------------------------------------------------------------------

void ak_model_reset() { model().reset(); }

void ak_model_option(const char *name, int value) { model().set_option(name ? name : "", value); }

void ak_model_set_time(uint32_t now) { model().set_time(now); }

const char *ak_model_error() { return error_text().c_str(); }

// -----------------------------------------------------------------------------
// Memories and registers
// -----------------------------------------------------------------------------

void ak_model_load_word(uint32_t addr, uint32_t data) { model().write_word(addr, data); }

uint32_t ak_model_read_word(uint32_t addr) { return model().read_word(addr); }

int ak_model_word_known(uint32_t addr) { return model().word_known(addr) ? 1 : 0; }

int ak_model_apb_write(uint32_t addr, uint32_t data, uint32_t strobe) {
  return model().apb_write(addr, data, strobe);
}

int ak_model_apb_read(uint32_t addr, uint32_t *data) { return model().apb_read(addr, *data); }

// -----------------------------------------------------------------------------
// Controller
// -----------------------------------------------------------------------------

int ak_model_retire(int ctx, uint32_t pc, uint32_t insn, int rd_we, int rd, uint32_t rd_value, int mem_we,
                    uint32_t mem_addr, uint32_t mem_strobe, uint32_t mem_wdata) {
  ak::Retire seen;
  seen.pc = pc;
  seen.insn = insn;
  seen.rd_we = rd_we != 0;
  seen.rd = rd;
  seen.rd_value = rd_value;
  seen.mem_we = mem_we != 0;
  seen.mem_addr = mem_addr;
  seen.mem_strobe = mem_strobe;
  seen.mem_wdata = mem_wdata;
  return verdict(model().retire(ctx, seen));
}

int ak_model_ctx_state(int ctx) { return model().context(ctx & 7).state; }

uint32_t ak_model_ctx_pc(int ctx) { return model().context(ctx & 7).pc; }

uint32_t ak_model_reg(int ctx, int rd) { return (rd & 31) ? model().context(ctx & 7).x[rd & 31] : 0; }

int ak_model_fault(int ctx, uint32_t *pc, uint32_t *value) {
  const ak::FaultRecord &f = model().context(ctx & 7).fault;
  *pc = f.pc;
  *value = f.value;
  return f.cause;
}

// -----------------------------------------------------------------------------
// Events, completions and aborts
// -----------------------------------------------------------------------------

void ak_model_event(int group, int ev) { model().post_group(group & 31, ev & 15); }

int ak_model_complete(int unit, int ctx, int slot, int status, uint32_t result0, uint32_t result1) {
  return verdict(model().complete(unit, ctx, slot, status, result0, result1));
}

int ak_model_abort(int group, int cause) { return verdict(model().abort_seen(group & 31, cause)); }

int ak_model_abort_set(uint32_t groups, const int *causes) {
  return verdict(model().abort_seen_set(groups, causes));
}

int ak_model_abort_end(int group) { return verdict(model().abort_end(group & 31)); }

// Restart of every group of a set, in group order; the texts of all
// mismatches are kept
int ak_model_abort_end_set(uint32_t groups) {
  int result = 0;
  std::string text;
  for (int g = 0; g < ak::kGroups; ++g) {
    if (!(groups >> g & 1)) continue;
    if (model().abort_end(g)) {
      result = 1;
      text += (text.empty() ? "" : "; ") + model().error();
    }
  }
  error_text() = text;
  return result;
}

// -----------------------------------------------------------------------------
// Jobs, banks and capture
// -----------------------------------------------------------------------------

int ak_model_run_job(int unit, int op, uint32_t desc_mask, const uint32_t *desc, const uint32_t *param,
                     uint32_t *result) {
  ak::Job job;
  job.unit = unit;
  job.op = op;
  job.desc_mask = desc_mask;
  for (int d = 0; d < ak::kDescs; ++d) {
    job.desc[d][0] = desc[2 * d];
    job.desc[d][1] = desc[2 * d + 1];
  }
  for (int p = 0; p < ak::kParams; ++p) job.param[p] = param[p];
  const ak::JobResult r = model().run_job(job);
  result[0] = r.result[0];
  result[1] = r.result[1];
  return r.modelled ? r.status : -1;
}

// One job on a bank image of 16 x 1,024 words, which is replaced by the
// image after the job. A scratch model is used, so the checking model of a
// testbench is not disturbed.
int ak_model_job_image(int unit, int op, uint32_t desc_mask, const uint32_t *desc, const uint32_t *param,
                       uint32_t *banks, uint32_t *result) {
  static ak::Model scratch;
  for (int b = 0; b < ak::kBanks; ++b) {
    for (int w = 0; w < ak::kBankWords; ++w) {
      scratch.write_word(ak::kBankBase + ak::kBankBytes * b + 4 * w, banks[b * ak::kBankWords + w]);
    }
  }
  ak::Job job;
  job.unit = unit;
  job.op = op;
  job.desc_mask = desc_mask;
  for (int d = 0; d < ak::kDescs; ++d) {
    job.desc[d][0] = desc[2 * d];
    job.desc[d][1] = desc[2 * d + 1];
  }
  for (int p = 0; p < ak::kParams; ++p) job.param[p] = param[p];
  const ak::JobResult r = scratch.run_job(job);
  for (int b = 0; b < ak::kBanks; ++b) {
    for (int w = 0; w < ak::kBankWords; ++w) banks[b * ak::kBankWords + w] = scratch.bank_word(b, w);
  }
  result[0] = r.result[0];
  result[1] = r.result[1];
  return r.modelled ? r.status : -1;
}

// One DMA descriptor on a bank image and a system memory image of `bytes`
// bytes at byte address `base`; addresses outside it answer DECERR
int ak_model_dma_image(int op, uint32_t desc_mask, const uint32_t *desc, const uint32_t *param, uint32_t *banks,
                       uint8_t *memory, uint32_t base, uint32_t bytes, uint32_t *result) {
  static ak::Model scratch;
  scratch.sysmem_clear();
  scratch.sysmem_region(base, bytes);
  for (uint32_t b = 0; b + 4 <= bytes; b += 4) {
    scratch.sysmem_write(base + b, memory[b] | memory[b + 1] << 8 | memory[b + 2] << 16 |
                                       static_cast<uint32_t>(memory[b + 3]) << 24);
  }
  for (int b = 0; b < ak::kBanks; ++b) {
    for (int w = 0; w < ak::kBankWords; ++w) {
      scratch.write_word(ak::kBankBase + ak::kBankBytes * b + 4 * w, banks[b * ak::kBankWords + w]);
    }
  }
  ak::Job job;
  job.unit = 5;
  job.op = op;
  job.desc_mask = desc_mask;
  for (int d = 0; d < ak::kDescs; ++d) {
    job.desc[d][0] = desc[2 * d];
    job.desc[d][1] = desc[2 * d + 1];
  }
  for (int p = 0; p < ak::kParams; ++p) job.param[p] = param[p];
  const ak::JobResult r = scratch.run_job(job);
  for (int b = 0; b < ak::kBanks; ++b) {
    for (int w = 0; w < ak::kBankWords; ++w) banks[b * ak::kBankWords + w] = scratch.bank_word(b, w);
  }
  for (uint32_t b = 0; b + 4 <= bytes; b += 4) {
    const uint32_t word = scratch.sysmem_read(base + b);
    for (int k = 0; k < 4; ++k) memory[b + k] = static_cast<uint8_t>(word >> (8 * k));
  }
  result[0] = r.result[0];
  result[1] = r.result[1];
  return r.status;
}

// System memory of the testbench's AXI subordinate, mirrored in the model
void ak_model_sysmem_region(uint32_t base, uint32_t bytes) { model().sysmem_region(base, bytes); }

void ak_model_sysmem_error(uint32_t addr) { model().sysmem_error(addr); }

void ak_model_sysmem_write(uint32_t addr, uint32_t data) { model().sysmem_write(addr, data); }

uint32_t ak_model_sysmem_read(uint32_t addr) { return model().sysmem_read(addr); }

int ak_model_agen(uint32_t word0, uint32_t word1, uint32_t *addr) {
  std::vector<uint32_t> seq;
  const int count = model().agen(word0, word1, seq);
  for (size_t e = 0; e < seq.size() && e < 2048; ++e) addr[e] = seq[e];
  return count;
}

uint32_t ak_model_result(int ctx, int slot, int word) {
  const ak::Slot &s = model().context(ctx & 7).slot[slot & 3];
  if (word == 0) return s.status;
  return s.result[(word - 1) & 1];
}

int ak_model_bank_owner(int bank) { return model().bank_owner(bank & 15).encode(); }

void ak_model_owner_seen(int bank, int owner, uint32_t edge) { model().owner_seen(bank, owner, edge); }

uint32_t ak_model_detect_edge(int channel) { return model().detect_edge(channel & 1); }

uint32_t ak_model_gain(uint32_t edge) { return model().gain_at(edge); }

void ak_model_sample_cycle(int valid, const int *i_value, const int *q_value) {
  model().sample_cycle(static_cast<uint32_t>(valid), i_value, q_value);
}

}  // extern "C"
