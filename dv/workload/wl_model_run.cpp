// =============================================================================
// wl_model_run.cpp : receive programs on the reference model alone
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <fstream>
#include <iterator>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "ak_model.h"

namespace {

// =============================================================================
// Settings
// =============================================================================

constexpr int      kOfdmPorts      = 4;
constexpr uint32_t kOfdmPeriod     = 9;
constexpr uint32_t kNbPeriod       = 180;
constexpr int      kGroupOfdm      = 1;
constexpr int      kGroupNb        = 2;
constexpr int      kCtxOfdm        = 0;
constexpr int      kCtxOfdmBack    = 1;
constexpr int      kCtxNb          = 4;
constexpr uint32_t kDeadlineOfdm   = 20000;
constexpr uint32_t kDeadlineNb     = 200000;
constexpr uint32_t kDrainCycles    = 60000;
constexpr uint32_t kStartCycles    = 40000;

// Job times are estimates from the unit documents and the architecture's
// budget, because the model has no cycle timing of its own.
uint32_t job_cycles(int unit, int op, uint32_t count, const uint32_t *param, uint32_t lags) {
  switch (unit) {
    case 0:
    case 1:
      // 256-point FFT through the memory unit, ak_cmac document section 6;
      // the headroom pass costs about 80 cycles of it
      if (op == 1) return (param[0] & 0x8) ? 416 : 336;
      if (op == 3) return lags * (count / 4 + 10) + 12;
      return count / 4 + 12;
    case 2:
      if (op == 3 + 5) return count / 4 * 3 / 2 + 16;
      return count / 4 + 12;
    case 3: return (param[1] & 0xFFF) + 2 * 31 + 40;
    case 4:
      if (op == 1) return count / 2 + 20;
      return count + 12;
    default: return count / 4 + 40;
  }
}

// =============================================================================
// System memory of a model that has a DMA unit
// =============================================================================

// A model without a DMA unit has no system memory; the driver then moves a
// DMA job's words itself.
template <typename M, typename = void>
struct HasSysmem : std::false_type {};
template <typename M>
struct HasSysmem<M, std::void_t<decltype(std::declval<const M &>().sysmem_read(0u))>> : std::true_type {};

template <typename M>
uint32_t sysmem_word(const M &model, uint32_t addr) {
  if constexpr (HasSysmem<M>::value) {
    return model.sysmem_read(addr);
  } else {
    (void)model;
    (void)addr;
    return 0;
  }
}

// =============================================================================
// Inputs
// =============================================================================

bool load_elf(const char *path, ak::Model &model) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  auto u32 = [&](size_t at) { uint32_t v = 0; if (at + 4 <= image.size()) std::memcpy(&v, &image[at], 4); return v; };
  auto u16 = [&](size_t at) { uint16_t v = 0; if (at + 2 <= image.size()) std::memcpy(&v, &image[at], 2); return v; };
  if (image.size() < 52 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0) return false;
  const uint32_t phoff = u32(28);
  for (int i = 0; i < u16(44); ++i) {
    const size_t ph = phoff + static_cast<size_t>(i) * u16(42);
    if (u32(ph) != 1) continue;
    const uint32_t offset = u32(ph + 4), paddr = u32(ph + 12), filesz = u32(ph + 16), memsz = u32(ph + 20);
    for (uint32_t b = 0; b < memsz; ++b) model.write_byte(paddr + b, b < filesz ? image[offset + b] : 0);
  }
  return true;
}

struct Port {
  std::vector<int> i_value;
  std::vector<int> q_value;
};

bool load_port(const std::string &path, Port &port) {
  std::ifstream file(path);
  if (!file) return false;
  std::string i_text, q_text;
  while (file >> i_text >> q_text) {
    int i_value = std::stoi(i_text, nullptr, 16), q_value = std::stoi(q_text, nullptr, 16);
    port.i_value.push_back(i_value >= 2048 ? i_value - 4096 : i_value);
    port.q_value.push_back(q_value >= 2048 ? q_value - 4096 : q_value);
  }
  return true;
}

// =============================================================================
// Scheduling
// =============================================================================

// Pick order of the interface specification, section 5.2
bool ranks_before(const ak::Model &model, int a, int b) {
  const ak::Group &ga = model.group(model.context(a).group);
  const ak::Group &gb = model.group(model.context(b).group);
  if (ga.armed != gb.armed) return ga.armed;
  if (ga.armed && ga.deadline != gb.deadline) {
    const int32_t diff = static_cast<int32_t>(ga.deadline - gb.deadline);
    if (diff != static_cast<int32_t>(0x80000000u)) return diff < 0;
    return a < b;
  }
  if (ga.period != gb.period) return ga.period < gb.period;
  if (ga.priority != gb.priority) return ga.priority > gb.priority;
  return a < b;
}

struct PendingJob;
bool ranks_job(const ak::Model &model, const PendingJob &a, const PendingJob &b);

// A context that waits for a queue slot retries at the next retry event,
// which comes every 16 cycles.
constexpr uint32_t kRetryPeriod = 16;

int pick(const ak::Model &model, uint32_t spinning, const uint32_t *retry_at, uint32_t now) {
  int best = -1;
  for (int c = 0; c < ak::kContexts; ++c) {
    const int state = model.context(c).state;
    if (spinning >> c & 1) {
      if (now < retry_at[c]) continue;
    } else if (state != ak::kReady && state != ak::kRunning) {
      continue;
    }
    if (best < 0 || ranks_before(model, c, best)) best = c;
  }
  return best;
}

struct PendingJob {
  int      unit;
  int      ctx;
  int      slot;
  int      op;
  uint32_t count;
  uint32_t issued;
  uint32_t banks;
  uint64_t seq;
  bool     started;
  uint32_t start;
  uint32_t param[4];
  uint32_t lags;
  uint32_t desc0[2];
};

bool ranks_job(const ak::Model &model, const PendingJob &a, const PendingJob &b) {
  const ak::Group &ga = model.group(model.context(a.ctx).group);
  const ak::Group &gb = model.group(model.context(b.ctx).group);
  if (model.context(a.ctx).group != model.context(b.ctx).group) {
    if (ga.armed != gb.armed) return ga.armed;
    if (ga.armed && ga.deadline != gb.deadline) return static_cast<int32_t>(ga.deadline - gb.deadline) < 0;
  }
  return a.seq < b.seq;
}

// Jobs a unit queue holds besides the running one
constexpr int kQueueSlots = 2;

// Stream ports of each unit, by descriptor slot (interface section 6.6)
constexpr uint32_t kUnitSlots[ak::kUnits] = {0x7, 0x7, 0x7, 0x3, 0x7, 0x1};


void drop_group(std::vector<PendingJob> *queue, const ak::Model &model, int group) {
  for (int u = 0; u < ak::kUnits; ++u) {
    queue[u].erase(std::remove_if(queue[u].begin(), queue[u].end(),
                                  [&](const PendingJob &j) { return model.context(j.ctx).group == group; }),
                   queue[u].end());
  }
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s PROGRAM.elf STIM_FOLDER [MAX_CYCLES]\n", argv[0]);
    return 2;
  }
  const std::string folder = argv[2];

  ak::Model model;
  model.reset();
  if (!load_elf(argv[1], model)) {
    std::printf("FAIL cannot load %s\n", argv[1]);
    return 1;
  }
  model.set_option("check_pick", 0);
  model.set_option("units_built", 0x3F);

  std::vector<Port> ports(5);
  bool have_ofdm = true, have_nb = true;
  for (int p = 0; p < kOfdmPorts; ++p) have_ofdm &= load_port(folder + "/port" + std::to_string(p) + ".txt", ports[p]);
  have_nb = load_port(folder + "/port4.txt", ports[4]);
  uint32_t length = 0;
  if (have_ofdm) length = std::max<uint32_t>(length, ports[0].i_value.size() * kOfdmPeriod);
  if (have_nb) length = std::max<uint32_t>(length, ports[4].i_value.size() * kNbPeriod);
  const uint32_t max_cycles = argc > 3 ? std::strtoul(argv[3], nullptr, 0) : length + kDrainCycles + kStartCycles;
  uint32_t stream_start = 0;

  // groups and contexts
  const uint32_t reg_base = 0x20000;
  model.set_time(0);
  model.apb_write(reg_base + 0x400 + 0x20 * kGroupOfdm, kDeadlineOfdm, 0xF);
  model.apb_write(reg_base + 0x404 + 0x20 * kGroupOfdm, 0x0 | (2 << 4), 0xF);
  model.apb_write(reg_base + 0x400 + 0x20 * kGroupNb, kDeadlineNb, 0xF);
  model.apb_write(reg_base + 0x404 + 0x20 * kGroupNb, 0x3 | (1 << 4), 0xF);
  // context, group, stack top, wake events, stream
  struct Boot {
    int      ctx;
    int      group;
    uint32_t stack;
    uint32_t wake;
    bool     ofdm;
  };
  const Boot boots[3] = {
      {kCtxOfdm, kGroupOfdm, 0x11C00, 1u << ak::kEvDetect0, true},
      {kCtxOfdmBack, kGroupOfdm, 0x11A00, 1u << ak::kEvSw, true},
      {kCtxNb, kGroupNb, 0x11800, 1u << ak::kEvDetect1, false},
  };
  const int contexts[3] = {kCtxOfdm, kCtxOfdmBack, kCtxNb};
  const int groups[2] = {kGroupOfdm, kGroupNb};
  for (const Boot &boot : boots) {
    if ((boot.ofdm && !have_ofdm) || (!boot.ofdm && !have_nb)) continue;
    const uint32_t base = reg_base + 0x100 + 0x40 * boot.ctx;
    model.apb_write(base + 0x10, boot.group, 0xF);
    model.apb_write(base + 0x08, 0, 0xF);
    model.apb_write(base + 0x0C, boot.stack, 0xF);
    model.apb_write(base + 0x14, boot.wake, 0xF);
    model.apb_write(base + 0x00, 1, 0xF);
  }

  std::vector<PendingJob> queue[ak::kUnits];
  uint32_t unit_done[ak::kUnits] = {};
  int running = -1;
  uint32_t spinning = 0;
  uint32_t retry_at[ak::kContexts] = {};
  uint32_t misses[ak::kGroups] = {};
  uint32_t aborts_sw[ak::kGroups] = {};
  uint32_t instructions = 0;
  uint32_t dma_emulated = 0;
  uint64_t ofdm_busy[ak::kUnits] = {};
  uint32_t ofdm_ffts = 0;
  uint64_t ofdm_instructions = 0;
  const bool profile = std::getenv("WL_PROFILE") != nullptr;
  std::vector<uint32_t> pc_count(0x4000, 0);
  uint64_t sequence = 0;
  const bool trace_channels = std::getenv("WL_TRACE") != nullptr;
  const bool keep_going = std::getenv("WL_NO_DEADLINE") != nullptr;
  int last_state[2] = {-1, -1};
  uint32_t last_fires[2] = {0, 0};
  uint32_t last_drop[2] = {0, 0};
  int last_ctx = -1;

  // Debug dumps: WL_DUMP="PC:HIT:BANK:FIRST:COUNT,..." prints bank words
  // when the program reaches PC for the HIT-th time
  struct Dump {
    uint32_t pc, hit, bank, first, count, seen;
  };
  std::vector<Dump> dumps;
  if (const char *text = std::getenv("WL_DUMP")) {
    std::string list = text;
    size_t at = 0;
    while (at < list.size()) {
      size_t end = list.find(',', at);
      if (end == std::string::npos) end = list.size();
      Dump dump{};
      if (std::sscanf(list.substr(at, end - at).c_str(), "%x:%u:%u:%u:%u", &dump.pc, &dump.hit, &dump.bank,
                      &dump.first, &dump.count) == 5) {
        dumps.push_back(dump);
      }
      at = end + 1;
    }
  }
  std::string failure;

  for (uint32_t now = 1; now < max_cycles && failure.empty(); ++now) {
    model.set_time(now);

    // samples, from the first cycle in which every channel in use is armed,
    // as a radio would start after the receive programs
    if (!stream_start) {
      const bool ofdm_ready = !have_ofdm || model.channel(0).state == ak::kChanArmed;
      const bool nb_ready = !have_nb || model.channel(1).state == ak::kChanArmed;
      if (ofdm_ready && nb_ready) {
        stream_start = now;
        std::printf("stream starts at cycle %u\n", now);
      }
    }
    uint32_t valid = 0;
    int i_value[5] = {}, q_value[5] = {};
    const uint32_t elapsed = stream_start ? now - stream_start : 0;
    if (stream_start && have_ofdm && elapsed % kOfdmPeriod == 0 && elapsed / kOfdmPeriod < ports[0].i_value.size()) {
      for (int p = 0; p < kOfdmPorts; ++p) {
        valid |= 1u << p;
        i_value[p] = ports[p].i_value[elapsed / kOfdmPeriod];
        q_value[p] = ports[p].q_value[elapsed / kOfdmPeriod];
      }
    }
    if (stream_start && have_nb && elapsed % kNbPeriod == 0 && elapsed / kNbPeriod < ports[4].i_value.size()) {
      valid |= 1u << 4;
      i_value[4] = ports[4].i_value[elapsed / kNbPeriod];
      q_value[4] = ports[4].q_value[elapsed / kNbPeriod];
    }
    if (valid) model.sample_cycle(valid, i_value, q_value);
    if (trace_channels) {
      for (int c = 0; c < 2; ++c) {
        const ak::Channel &chan = model.channel(c);
        if (chan.state != last_state[c] || chan.fires != last_fires[c] || (chan.drop && !last_drop[c])) {
          last_drop[c] = chan.drop;
          std::printf("cycle %u channel %d state %d fires %u wr %u trig %u fill %u base %u drop %u\n", now, c,
                      chan.state, chan.fires, chan.wr, chan.trig, chan.fill, chan.base, chan.drop);
          last_state[c] = chan.state;
          last_fires[c] = chan.fires;
        }
      }
    }

    // deadline watchdog
    for (int g : groups) {
      const ak::Group &group = model.group(g);
      if (group.armed && static_cast<int32_t>(now - group.deadline) > 0) {
        misses[g]++;
        std::printf("MISS group %d at cycle %u, deadline %u\n", g, now, group.deadline);
        if (keep_going) {
          // functional debugging: count the miss and move the deadline on
          model.context_mut(model.context(kCtxOfdm).group == g ? kCtxOfdm : kCtxNb);
          const_cast<ak::Group &>(group).deadline = now + 100000;
          continue;
        }
        model.abort_seen(g, ak::kCauseMiss);
        model.abort_end(g);
        drop_group(queue, model, g);
        if (running >= 0 && model.context(running).group == g) running = -1;
      }
    }

    // Units: a queued job may start when its unit is free and every earlier
    // job on one of its banks has completed, as the bank tickets require.
    // Among those the earliest group deadline starts first, then issue order.
    for (int u = 0; u < ak::kUnits; ++u) {
      auto running_job = std::find_if(queue[u].begin(), queue[u].end(), [](const PendingJob &j) { return j.started; });
      if (running_job == queue[u].end() && now >= unit_done[u]) {
        for (auto candidate = queue[u].begin(); candidate != queue[u].end(); ++candidate) {
          if (now <= candidate->issued) continue;
          bool blocked = false;
          for (auto older = queue[u].begin(); older != candidate && !blocked; ++older) {
            if (model.context(older->ctx).group == model.context(candidate->ctx).group) blocked = true;
          }
          for (int v = 0; v < ak::kUnits && !blocked; ++v) {
            for (const PendingJob &other : queue[v]) {
              if (other.seq < candidate->seq && (other.banks & candidate->banks)) blocked = true;
            }
          }
          if (blocked) continue;
          if (running_job == queue[u].end() || ranks_job(model, *candidate, *running_job)) running_job = candidate;
        }
        if (running_job != queue[u].end()) {
          running_job->started = true;
          running_job->start = now;
        }
      }
      if (running_job == queue[u].end() || !running_job->started) continue;
      PendingJob job = *running_job;
      if (now < job.start + job_cycles(u, job.op, job.count, job.param, job.lags)) continue;
      const int verdict = model.complete(u, job.ctx, job.slot, 0, 0, 0);
      const std::string error = model.error();
      const uint32_t words = (job.desc0[0] >> 21) ? (job.desc0[0] >> 21) : 1024;
      if (u == ak::kUnits - 1 && verdict != 2 && (model.context(job.ctx).slot[job.slot].status >> 4 & 7) == 0) {
        std::string hex;
        char text[12];
        for (uint32_t w = 0; w < words; ++w) {
          const uint32_t value = sysmem_word(model, job.param[0] + 4 * w);
          std::snprintf(text, sizeof text, "%02x%02x%02x%02x", value & 0xFF, (value >> 8) & 0xFF,
                        (value >> 16) & 0xFF, value >> 24);
          hex += text;
        }
        std::printf("dma ctx %d address %08x words %u data %s\n", job.ctx, job.param[0], words, hex.c_str());
      }
      if (verdict == 2 && u == ak::kUnits - 1) {
        // The model has no DMA unit. The driver moves the words as the DMA
        // document's byte order gives and reports that it did.
        const uint32_t base = job.desc0[0] & 0x3FF;
        const uint32_t bank = (job.desc0[1] >> 20) & 0xF;
        std::string hex;
        char text[12];
        for (uint32_t w = 0; w < words; ++w) {
          const uint32_t value = model.bank_word(bank, base + w);
          std::snprintf(text, sizeof text, "%02x%02x%02x%02x", value & 0xFF, (value >> 8) & 0xFF,
                        (value >> 16) & 0xFF, value >> 24);
          hex += text;
        }
        std::printf("dma ctx %d address %08x words %u data %s\n", job.ctx, job.param[0], words, hex.c_str());
        model.post_context(job.ctx, ak::kEvDma);
        dma_emulated++;
      } else if (verdict == 2) {
        failure = "unit " + std::to_string(u) + " op " + std::to_string(job.op) + " has no model (context " +
                  std::to_string(job.ctx) + ")";
      } else if (verdict == 1 && error.rfind("completion unit", 0) != 0) {
        failure = "completion refused by the model: " + error;
      }
      if (trace_channels) {
        const ak::Slot &slot = model.context(job.ctx).slot[job.slot];
        std::printf("cycle %u complete unit %d op %d ctx %d slot %d status %u results %08x %08x\n", now, u, job.op,
                    job.ctx, job.slot, (slot.status >> 4) & 7, slot.result[0], slot.result[1]);
      }
      if (model.context(job.ctx).group == kGroupOfdm) {
        ofdm_busy[u] += now - job.start;
        if (u <= 1 && job.op == 1) ofdm_ffts++;
      }
      unit_done[u] = now + 1;
      queue[u].erase(running_job);
    }
    if (!failure.empty()) break;

    // controller: one instruction a cycle
    if (running < 0 || model.context(running).state == ak::kWaiting) running = pick(model, spinning, retry_at, now);
    if (running < 0) continue;
    for (Dump &dump : dumps) {
      if (model.context(running).pc != dump.pc) continue;
      ++dump.seen;
      if (dump.hit && dump.seen != dump.hit) continue;
      std::printf("dump %x %u ctx %d cycle %u bank %u:", dump.pc, dump.seen, running, now, dump.bank);
      for (uint32_t w = 0; w < dump.count; ++w) {
        std::printf(" %08x", dump.bank < 16 ? model.bank_word(dump.bank, dump.first + w)
                                            : model.read_word(0x10000 + 4 * (dump.first + w)));
      }
      std::printf("\n");
    }
    const ak::Step probe = model.execute(running, false, nullptr);
    if (probe.kind == ak::Step::kFaulted) {
      char text[160];
      std::snprintf(text, sizeof text, "context %d faults with cause %d at pc 0x%05x, value 0x%08x", running,
                    probe.fault, probe.rec.pc, probe.fault_value);
      failure = text;
      break;
    }
    if (probe.kind == ak::Step::kRetry) {
      ak::Context &c = model.context_mut(running);
      if (probe.wait_mask || probe.wait_units) {
        c.state = ak::kWaiting;
        c.wait_mask = probe.wait_mask;
        c.wait_units = probe.wait_units;
        spinning &= ~(1u << running);
      } else {
        spinning |= 1u << running;
        retry_at[running] = now + kRetryPeriod;
      }
      running = -1;
      continue;
    }
    // an issue to a unit whose queue is full waits and retries
    if ((probe.rec.insn & 0x7F) == 0x7B) {
      const int unit = (probe.rec.insn >> 12) & 7;
      const auto queued = std::count_if(queue[unit].begin(), queue[unit].end(),
                                        [](const PendingJob &j) { return !j.started; });
      if (queued >= kQueueSlots) {
        spinning |= 1u << running;
        retry_at[running] = now + kRetryPeriod;
        running = -1;
        continue;
      }
    }
    spinning &= ~(1u << running);
    const int ctx = running;
    if (trace_channels && ctx != last_ctx) {
      std::printf("cycle %u run ctx %d pc 0x%05x\n", now, ctx, probe.rec.pc);
      last_ctx = ctx;
    }
    const ak::Context before = model.context(ctx);
    if (model.retire(ctx, probe.rec) != 0) {
      failure = "model rejects its own step: " + model.error();
      break;
    }
    instructions++;
    if (before.group == kGroupOfdm) ofdm_instructions++;
    if (profile) pc_count[probe.rec.pc & 0x3FFF]++;
    if ((probe.rec.insn & 0x7F) == 0x7B) {
      const int unit = (probe.rec.insn >> 12) & 7;
      const uint32_t mask = (probe.rec.insn >> 15) & 0xF;
      const int first = mask ? __builtin_ctz(mask) : 0;
      const uint32_t count_field = before.desc[first][0] >> 21;
      uint32_t banks = 0;
      for (int d = 0; d < ak::kDescs; ++d) {
        if ((mask >> d & 1) && (kUnitSlots[unit] >> d & 1)) banks |= 1u << ((before.desc[d][1] >> 20) & 0xF);
      }
      const uint32_t lags_field = before.desc[2][0] >> 21;
      if (trace_channels) {
        std::printf("cycle %u issue %llu unit %d op %u ctx %d banks %04x param %08x %08x\n", now,
                    static_cast<unsigned long long>(sequence), unit, probe.rec.insn >> 25, ctx, banks,
                    before.param[0], before.param[1]);
      }
      queue[unit].push_back({unit, ctx, static_cast<int>((probe.rec.insn >> 7) & 3),
                             static_cast<int>(probe.rec.insn >> 25), count_field ? count_field : 1024, now, banks,
                             sequence++, false, 0,
                             {before.param[0], before.param[1], before.param[2], before.param[3]},
                             lags_field ? lags_field : 1024, {before.desc[0][0], before.desc[0][1]}});
    }
    if (probe.stop) {
      const int g = before.group;
      aborts_sw[g]++;
      model.abort_seen(g, ak::kCauseSw);
      model.abort_end(g);
      drop_group(queue, model, g);
      running = -1;
    } else if (probe.yield) {
      running = -1;
    }
  }

  // report
  std::printf("cycles %u instructions %u\n", model.time(), instructions);
  for (int g : groups) {
    const ak::Group &group = model.group(g);
    std::printf("group %d misses %u aborts %u software_aborts %u min_slack %d\n", g, misses[g], group.aborts,
                aborts_sw[g], group.min_slack);
  }
  // Unit time of the OFDM group for each transformed symbol (four FFTs),
  // from the estimated job times
  for (int u = 0; u < ak::kUnits; ++u) {
    std::printf("budget unit %d cycles %llu symbols %u\n", u, static_cast<unsigned long long>(ofdm_busy[u]),
                ofdm_ffts / 4);
  }
  if (profile) {
    for (uint32_t pc = 0; pc < 0x4000; ++pc) {
      if (pc_count[pc]) std::printf("profile %05x %u\n", pc, pc_count[pc]);
    }
  }
  std::printf("budget unit ctl cycles %llu symbols %u\n", static_cast<unsigned long long>(ofdm_instructions),
              ofdm_ffts / 4);
  for (int c = 0; c < 2; ++c) {
    const ak::Channel &chan = model.channel(c);
    std::printf("channel %d state %d drop %u trig %u\n", c, chan.state, chan.drop, chan.trig);
  }
  // smallest slack per deadline kind, kept by the programs
  for (uint32_t kind = 0; kind < 5; ++kind) {
    std::printf("slack kind %u min %d count %u\n", kind, static_cast<int32_t>(model.read_word(0x11F80 + 8 * kind)),
                model.read_word(0x11F84 + 8 * kind));
  }
  for (int stream = 0; stream < 2; ++stream) {
    for (uint32_t k = 0; k < 24; ++k) {
      const uint32_t base = 0x11C00 + 0x180 * stream + 16 * k;
      const uint32_t stage = model.read_word(base + 4);
      if (!stage) continue;
      std::printf("record %d %u trig %u stage %u rate %u crc %u length %u cycles %u\n", stream, k,
                  model.read_word(base), stage & 0xFF, (stage >> 8) & 0xFF, (stage >> 16) & 1,
                  model.read_word(base + 8), model.read_word(base + 12));
    }
  }
  for (int c : contexts) {
    const ak::Context &context = model.context(c);
    std::printf("context %d state %d pc 0x%05x\n", c, context.state, context.pc);
  }
  if (dma_emulated) {
    std::printf("NOTE %u DMA jobs moved by the driver, because the model has no DMA unit\n", dma_emulated);
  }
  if (!failure.empty()) {
    std::printf("FAIL %s at cycle %u\n", failure.c_str(), model.time());
    return 1;
  }
  std::printf("END\n");
  return 0;
}
