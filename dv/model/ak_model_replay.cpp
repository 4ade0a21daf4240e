// =============================================================================
// ak_model_replay.cpp : retire trace of a simulation checked by the model
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "ak_model.h"

int main(int argc, char **argv) {
  if (argc < 4) {
    std::fprintf(stderr,
                 "usage: %s IMAGE TRACE [bank:B:G]... [regerr:OFFSET] CTX:PC:GROUP...\n"
                 "  IMAGE: lines \"address word\" in hex\n"
                 "  TRACE: lines R (retire), ABORT and FAULTREC of the controller unit testbench\n",
                 argv[0]);
    return 2;
  }
  ak::Model model;
  model.set_option("check_pick", 0);

  // the controller unit testbench builds CMAC0 alone
  model.set_option("units_built", 0x01);

  // image
  std::ifstream image(argv[1]);
  if (!image) {
    std::fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  std::string line;
  int words = 0;
  while (std::getline(image, line)) {
    uint32_t addr = 0;
    uint32_t data = 0;
    if (std::sscanf(line.c_str(), "%x %x", &addr, &data) != 2) {
      std::fprintf(stderr, "image line does not parse: %s\n", line.c_str());
      return 2;
    }
    model.write_word(addr, data);
    words++;
  }

  // banks held by groups outside the test, then contexts
  for (int i = 3; i < argc; ++i) {
    unsigned bank = 0;
    unsigned owner = 0;
    unsigned offset = 0;
    if (std::sscanf(argv[i], "regerr:%x", &offset) == 1) {
      model.set_option("reg_error_from", static_cast<int>(offset));
      continue;
    }
    if (std::sscanf(argv[i], "bank:%u:%u", &bank, &owner) == 2 && bank < 16 && owner < 32) {
      model.force_owner(static_cast<int>(bank), ak::Owner{ak::kOwnGroup, static_cast<int>(owner)});
      continue;
    }
    unsigned ctx = 0;
    uint32_t pc = 0;
    unsigned group = 0;
    if (std::sscanf(argv[i], "%u:%x:%u", &ctx, &pc, &group) != 3 || ctx > 7 || group > 31) {
      std::fprintf(stderr, "bad context argument %s\n", argv[i]);
      return 2;
    }
    const uint32_t block = 0x20100 + 0x40 * ctx;
    model.apb_write(block + 0x08, pc, 0xf);
    model.apb_write(block + 0x0c, 0, 0xf);
    model.apb_write(block + 0x10, group, 0xf);
    model.apb_write(block + 0x00, 1, 0xf);
  }

  // trace
  std::ifstream trace(argv[2]);
  if (!trace) {
    std::fprintf(stderr, "cannot read %s\n", argv[2]);
    return 2;
  }
  int records = 0;
  int mismatches = 0;
  int faults = 0;
  std::vector<int> aborting;
  auto report = [&](const std::string &text) {
    mismatches++;
    if (mismatches <= 10) std::printf("%s\n", text.c_str());
  };
  while (std::getline(trace, line)) {
    // aborts start at once and restart when the trace has ended, because
    // the unit testbench does not log its restart pulse
    if (line.rfind("ABORT ", 0) == 0) {
      unsigned long cycle = 0;
      int group = 0;
      int cause = 0;
      if (std::sscanf(line.c_str(), "ABORT %lu %d %d", &cycle, &group, &cause) != 3) {
        std::fprintf(stderr, "trace line does not parse: %s\n", line.c_str());
        return 2;
      }
      model.set_time(static_cast<uint32_t>(cycle));
      if (model.abort_seen(group & 31, cause)) report("abort: " + model.error());
      aborting.push_back(group & 31);
      continue;
    }
    if (line.rfind("FAULTREC ", 0) == 0) {
      for (int group : aborting) {
        if (model.abort_end(group)) report("abort end: " + model.error());
      }
      aborting.clear();
      int ctx = 0;
      int cause = 0;
      uint32_t pc = 0;
      uint32_t value = 0;
      if (std::sscanf(line.c_str(), "FAULTREC %d %d %x %x", &ctx, &cause, &pc, &value) != 4 || ctx < 0 ||
          ctx > 7) {
        std::fprintf(stderr, "trace line does not parse: %s\n", line.c_str());
        return 2;
      }
      const ak::FaultRecord &f = model.context(ctx).fault;
      if (f.cause != cause || (cause && (f.pc != pc || f.value != value))) {
        char text[200];
        std::snprintf(text, sizeof text, "fault record ctx %d: model cause %d pc %08x value %08x, seen %d %08x %08x",
                      ctx, f.cause, f.pc, f.value, cause, pc, value);
        report(text);
      }
      faults++;
      continue;
    }
    if (line.rfind("R ", 0) != 0) continue;
    std::istringstream in(line.substr(2));
    unsigned long cycle = 0;
    int ctx = 0;
    int rd_we = 0;
    int rd = 0;
    int mem_we = 0;
    ak::Retire r;
    in >> std::dec >> cycle >> ctx >> std::hex >> r.pc >> r.insn >> std::dec >> rd_we >> rd >> std::hex >>
        r.rd_value >> std::dec >> mem_we >> std::hex >> r.mem_addr >> r.mem_strobe >> r.mem_wdata;
    if (!in) {
      std::fprintf(stderr, "trace line does not parse: %s\n", line.c_str());
      return 2;
    }
    r.rd_we = rd_we != 0;
    r.rd = rd;
    r.mem_we = mem_we != 0;
    model.set_time(static_cast<uint32_t>(cycle));
    records++;
    if (model.retire(ctx, r)) report("cycle " + std::to_string(cycle) + ": " + model.error());
  }
  std::printf("replay: %d image words, %d records, %d fault records, %d mismatches\n", words, records, faults,
              mismatches);
  if (records == 0) return 1;
  return mismatches ? 1 : 0;
}
