// =============================================================================
// ak_model_main.cpp : standalone scalar run with a commit log
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iterator>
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

void print_commit(const ak::Step &step) {
  const ak::Retire &r = step.rec;
  if (step.length == 2) std::printf("core   0: 3 0x%08x (0x%04x)", r.pc, r.insn & 0xffff);
  else std::printf("core   0: 3 0x%08x (0x%08x)", r.pc, r.insn);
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

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  long max_steps = 1000000;
  const char *path = nullptr;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--max") == 0 && i + 1 < argc) max_steps = std::strtol(argv[++i], nullptr, 0);
    else path = argv[i];
  }
  if (!path) {
    std::fprintf(stderr, "usage: %s [--max N] PROGRAM.elf\n", argv[0]);
    return 2;
  }

  ak::Model model;
  Program program;
  if (!load_elf(path, model, program)) {
    std::fprintf(stderr, "cannot load %s\n", path);
    return 2;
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
