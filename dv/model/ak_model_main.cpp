// =============================================================================
// ak_model_main.cpp : standalone scalar run with a commit log
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iterator>
#include <sstream>
#include <string>
#include <vector>

#include "ak_model.h"

namespace {

// =============================================================================
// ELF32 loading
// =============================================================================

template <typename T>
T load(const std::vector<uint8_t> &image, size_t offset) {
  T value{};
  if (offset + sizeof(T) <= image.size()) std::memcpy(&value, image.data() + offset, sizeof(T));
  return value;
}

struct Program {
  uint32_t entry  = 0;
  uint32_t tohost = 0;
  bool     has_tohost = false;
};

bool load_elf(const char *path, ak::Model &model, Program &program) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (image.size() < 52 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0 || image[4] != 1) return false;

  program.entry = load<uint32_t>(image, 24);
  const uint32_t phoff = load<uint32_t>(image, 28);
  const uint32_t shoff = load<uint32_t>(image, 32);
  const uint16_t phentsize = load<uint16_t>(image, 42);
  const uint16_t phnum = load<uint16_t>(image, 44);
  const uint16_t shentsize = load<uint16_t>(image, 46);
  const uint16_t shnum = load<uint16_t>(image, 48);

  // loadable segments
  for (uint16_t i = 0; i < phnum; ++i) {
    const size_t ph = phoff + static_cast<size_t>(i) * phentsize;
    if (load<uint32_t>(image, ph) != 1) continue;
    const uint32_t offset = load<uint32_t>(image, ph + 4);
    const uint32_t paddr = load<uint32_t>(image, ph + 12);
    const uint32_t filesz = load<uint32_t>(image, ph + 16);
    const uint32_t memsz = load<uint32_t>(image, ph + 20);
    for (uint32_t b = 0; b < memsz; ++b) {
      const uint8_t value = (b < filesz && offset + b < image.size()) ? image[offset + b] : 0;
      model.write_byte(paddr + b, value);
    }
  }

  // tohost symbol
  for (uint16_t i = 0; i < shnum; ++i) {
    const size_t sh = shoff + static_cast<size_t>(i) * shentsize;
    if (load<uint32_t>(image, sh + 4) != 2) continue;
    const uint32_t symoff = load<uint32_t>(image, sh + 16);
    const uint32_t symsize = load<uint32_t>(image, sh + 20);
    const uint32_t link = load<uint32_t>(image, sh + 24);
    const size_t strsh = shoff + static_cast<size_t>(link) * shentsize;
    const uint32_t stroff = load<uint32_t>(image, strsh + 16);
    for (uint32_t s = 0; s + 16 <= symsize; s += 16) {
      const uint32_t name = load<uint32_t>(image, symoff + s);
      const char *text = reinterpret_cast<const char *>(image.data() + stroff + name);
      if (stroff + name < image.size() && std::strcmp(text, "tohost") == 0) {
        program.tohost = load<uint32_t>(image, symoff + s + 4);
        program.has_tohost = true;
      }
    }
  }
  return true;
}

// =============================================================================
// Commit log in the format of Spike's --log-commits
// =============================================================================

void print_commit(const ak::Step &step, int ctx = 0) {
  const ak::Retire &r = step.rec;
  if (step.length == 2) std::printf("core %3d: 3 0x%08x (0x%04x)", ctx, r.pc, r.insn & 0xffff);
  else std::printf("core %3d: 3 0x%08x (0x%08x)", ctx, r.pc, r.insn);
  if (r.rd_we) std::printf(" x%-2d 0x%08x", r.rd, r.rd_value);
  if (step.is_load) std::printf(" mem 0x%08x", step.mem_addr);
  if (r.mem_we) {
    const uint32_t value = r.mem_wdata >> (8 * (step.mem_addr & 3));
    if (step.mem_size == 1) std::printf(" mem 0x%08x 0x%02x", step.mem_addr, value & 0xff);
    else if (step.mem_size == 2) std::printf(" mem 0x%08x 0x%04x", step.mem_addr, value & 0xffff);
    else std::printf(" mem 0x%08x 0x%08x", step.mem_addr, value);
  }
  std::printf("\n");
}

// =============================================================================
// System run: set-up file, samples, every context, jobs completed at issue
// =============================================================================

uint32_t number(const std::string &text) { return static_cast<uint32_t>(std::strtoul(text.c_str(), nullptr, 0)); }

struct SampleLine {
  uint32_t cycle = 0;
  uint32_t valid = 0;
  int      i_value[5] = {};
  int      q_value[5] = {};
};

struct Dump {
  int      bank  = -1;
  int      first = 0;
  int      count = 0;
  uint32_t addr  = 0;
};

bool read_setup(const char *path, ak::Model &model, bool &started) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream in(line.substr(0, line.find('#')));
    std::string kind, a, b;
    if (!(in >> kind)) continue;
    in >> a >> b;
    if (kind == "apb") {
      if (model.apb_write(number(a), number(b), 0xf) != 0) {
        std::fprintf(stderr, "setup: APB write %s %s refused\n", a.c_str(), b.c_str());
        return false;
      }
      const uint32_t addr = number(a);
      started |= addr >= 0x20100 && addr < 0x20300 && (addr - 0x20100) % 0x40 == 0 && (number(b) & 1);
    } else if (kind == "word") {
      model.write_word(number(a), number(b));
    } else if (kind == "region") {
      model.sysmem_region(number(a), number(b));
    } else if (kind == "mem") {
      model.sysmem_write(number(a), number(b));
    } else if (kind == "units") {
      model.set_option("units_built", static_cast<int>(number(a)));
    } else {
      std::fprintf(stderr, "setup: unknown line '%s'\n", line.c_str());
      return false;
    }
  }
  return true;
}

bool read_samples(const char *path, std::vector<SampleLine> &lines) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream in(line.substr(0, line.find('#')));
    SampleLine s;
    std::string cycle, valid;
    if (!(in >> cycle)) continue;
    if (!(in >> valid)) return false;
    s.cycle = number(cycle);
    s.valid = number(valid);
    for (int p = 0; p < 5; ++p) {
      if (!(in >> s.i_value[p] >> s.q_value[p])) return false;
    }
    lines.push_back(s);
  }
  return true;
}

void print_dumps(const ak::Model &model, const std::vector<Dump> &dumps) {
  for (const Dump &d : dumps) {
    for (int w = 0; w < d.count; ++w) {
      if (d.bank < 0) {
        const uint32_t addr = d.addr + 4 * static_cast<uint32_t>(w);
        std::printf("mem 0x%08x 0x%08x\n", addr, model.sysmem_read(addr));
      } else {
        std::printf("bank %2d %4d 0x%08x\n", d.bank, d.first + w, model.bank_word(d.bank, d.first + w));
      }
    }
  }
  for (int k = 0; k < ak::kContexts; ++k) {
    const ak::Context &c = model.context(k);
    for (int s = 0; s < ak::kSlots; ++s) {
      if (!(c.slot[s].status >> 31)) continue;
      std::printf("slot %d %d 0x%08x 0x%08x 0x%08x\n", k, s, c.slot[s].status, c.slot[s].result[0],
                  c.slot[s].result[1]);
    }
  }
}

int run_system(ak::Model &model, const Program &program, long max_cycles, const std::vector<SampleLine> &samples,
               const std::vector<Dump> &dumps) {
  size_t next_sample = 0;
  int running = -1;
  ak::CtlTiming timing;
  long busy_until = 0;
  auto report = [&timing](long n) {
    std::printf("timing cycles %ld instructions %llu bank %llu register %llu divide %llu hazard %llu "
                "redirect %llu switch %llu\n", n, static_cast<unsigned long long>(timing.instructions),
                static_cast<unsigned long long>(timing.bank_cycles),
                static_cast<unsigned long long>(timing.reg_cycles),
                static_cast<unsigned long long>(timing.divide_cycles),
                static_cast<unsigned long long>(timing.hazard_cycles),
                static_cast<unsigned long long>(timing.redirect_cycles),
                static_cast<unsigned long long>(timing.switch_cycles));
  };
  for (long n = 0; n < max_cycles; ++n) {
    model.set_time(static_cast<uint32_t>(n));
    while (next_sample < samples.size() && samples[next_sample].cycle <= static_cast<uint32_t>(n)) {
      const SampleLine &s = samples[next_sample++];
      model.sample_cycle(s.valid, s.i_value, s.q_value);
    }
    const int missed = model.deadline_missed();
    if (missed >= 0) {
      std::printf("cycle %ld: deadline miss of group %d\n", n, missed);
      model.abort_seen(missed, ak::kCauseMiss);
      model.abort_end(missed);
    }

    // the controller is still busy with the cycles of its last instruction
    if (n < busy_until) continue;

    if (running < 0 || model.context(running).state != ak::kRunning) running = model.pick_ready();
    if (running < 0) {
      if (next_sample < samples.size()) continue;
      std::fprintf(stderr, "cycle %ld: no context can run\n", n);
      print_dumps(model, dumps);
      return 3;
    }
    model.context_mut(running).state = ak::kRunning;

    const ak::Step step = model.execute(running, true, nullptr);
    busy_until = n + timing.charge(running, step, static_cast<uint32_t>(n));
    int cause = ak::kCauseSw;
    if (step.kind == ak::Step::kRetired) print_commit(step, running);
    if (step.kind == ak::Step::kFaulted) {
      std::printf("cycle %ld: context %d fault cause %d value 0x%08x\n", n, running, step.fault, step.fault_value);
      cause = ak::kCauseFault;
    }
    if (step.kind != ak::Step::kRetired || step.yield || step.stop) {
      model.leave(running, step);
      running = -1;
    }
    if (program.has_tohost && step.rec.mem_we && (step.mem_addr & ~3u) == program.tohost) {
      print_dumps(model, dumps);
      report(busy_until);
      return 0;
    }

    // jobs complete as soon as they are issued
    while (model.jobs_outstanding()) {
      if (model.complete_next() < 0) {
        std::fprintf(stderr, "cycle %ld: a job of a unit without a model was issued\n", n);
        return 1;
      }
      for (int g : model.take_abort_requests()) {
        model.abort_seen(g, ak::kCauseBounds);
        model.abort_end(g);
      }
    }
    model.wake_resource_waiters();
    for (int g : model.take_abort_requests()) {
      std::printf("cycle %ld: abort of group %d\n", n, g);
      model.abort_seen(g, cause);
      model.abort_end(g);
      if (running >= 0 && model.context(running).group == g) running = -1;
    }
  }
  std::fprintf(stderr, "no tohost store within %ld cycles\n", max_cycles);
  print_dumps(model, dumps);
  return 1;
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  long max_steps = 1000000;
  const char *path = nullptr;
  const char *setup = nullptr;
  const char *sample_path = nullptr;
  bool system = false;
  std::vector<Dump> dumps;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--max" && i + 1 < argc) max_steps = std::strtol(argv[++i], nullptr, 0);
    else if (arg == "--system") system = true;
    else if (arg == "--setup" && i + 1 < argc) setup = argv[++i];
    else if (arg == "--samples" && i + 1 < argc) sample_path = argv[++i];
    else if (arg == "--dump" && i + 1 < argc) {
      Dump d;
      if (std::sscanf(argv[++i], "%d:%d:%d", &d.bank, &d.first, &d.count) != 3) {
        std::fprintf(stderr, "--dump takes BANK:FIRST:COUNT\n");
        return 2;
      }
      dumps.push_back(d);
    } else if (arg == "--dump-mem" && i + 1 < argc) {
      Dump d;
      if (std::sscanf(argv[++i], "%x:%d", &d.addr, &d.count) != 2) {
        std::fprintf(stderr, "--dump-mem takes ADDR:COUNT (hex address, word count)\n");
        return 2;
      }
      dumps.push_back(d);
    } else {
      path = argv[i];
    }
  }
  if (!path) {
    std::fprintf(stderr,
                 "usage: %s [--max N] PROGRAM.elf\n"
                 "       %s --system [--setup FILE] [--samples FILE] [--dump BANK:FIRST:COUNT] [--dump-mem ADDR:COUNT]\n"
                 "          [--max N] PROGRAM.elf\n",
                 argv[0], argv[0]);
    return 2;
  }

  ak::Model model;
  Program program;
  if (!load_elf(path, model, program)) {
    std::fprintf(stderr, "cannot load %s\n", path);
    return 2;
  }

  if (system) {
    bool started = false;
    if (setup && !read_setup(setup, model, started)) {
      std::fprintf(stderr, "cannot read set-up file %s\n", setup);
      return 2;
    }
    std::vector<SampleLine> samples;
    if (sample_path && !read_samples(sample_path, samples)) {
      std::fprintf(stderr, "cannot read sample file %s\n", sample_path);
      return 2;
    }
    if (!started) {
      ak::Context &first = model.context_mut(0);
      first.start_pc = program.entry;
      model.start_context(0);
    }
    return run_system(model, program, max_steps, samples, dumps);
  }
  ak::Context &c = model.context_mut(0);
  c.start_pc = program.entry;
  c.start_sp = 0;
  model.start_context(0);

  for (long n = 0; n < max_steps; ++n) {
    model.set_time(static_cast<uint32_t>(n));
    const ak::Step step = model.execute(0, true, nullptr);
    if (step.kind == ak::Step::kFaulted) {
      std::fprintf(stderr, "fault cause %d at pc 0x%08x value 0x%08x\n", step.fault, c.pc, step.fault_value);
      return 1;
    }
    if (step.kind == ak::Step::kRetry) {
      std::fprintf(stderr, "context waits at pc 0x%08x with no other context to run\n", c.pc);
      return 1;
    }
    print_commit(step);
    if (program.has_tohost && step.rec.mem_we && (step.mem_addr & ~3u) == program.tohost) return 0;
  }
  std::fprintf(stderr, "no tohost store within %ld instructions\n", max_steps);
  return 1;
}
