// =============================================================================
// ak_model_test.cpp : directed tests of the reference model
// =============================================================================

#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "ak_model.h"

namespace {

int failures = 0;

void check(bool ok, const std::string &what) {
  if (!ok) {
    std::printf("FAIL %s\n", what.c_str());
    failures++;
  }
}

// =============================================================================
// Encoders
// =============================================================================

uint32_t r_type(int opcode, int f3, int f7, int rd, int rs1, int rs2) {
  return static_cast<uint32_t>(f7) << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 | rd << 7 | opcode;
}

uint32_t i_type(int opcode, int f3, int rd, int rs1, int imm) {
  return (static_cast<uint32_t>(imm) & 0xfff) << 20 | rs1 << 15 | f3 << 12 | rd << 7 | opcode;
}

uint32_t addi(int rd, int rs1, int imm) { return i_type(0x13, 0, rd, rs1, imm); }
uint32_t lui(int rd, uint32_t value) { return (value & 0xfffff000u) | rd << 7 | 0x37; }
uint32_t lw(int rd, int rs1, int imm) { return i_type(0x03, 2, rd, rs1, imm); }
uint32_t sw(int rs2, int rs1, int imm) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (u >> 5 & 0x7f) << 25 | rs2 << 20 | rs1 << 15 | 2 << 12 | (u & 31) << 7 | 0x23;
}

uint32_t yield() { return r_type(0x0b, 0, 0, 0, 0, 0); }
uint32_t wait(int rd, int rs1) { return r_type(0x0b, 0, 1, rd, rs1, 0); }
uint32_t vwait(int rs1) { return r_type(0x0b, 0, 2, 0, rs1, 0); }
uint32_t post(int rs1) { return r_type(0x0b, 0, 3, 0, rs1, 0); }
uint32_t done() { return r_type(0x0b, 0, 4, 0, 0, 0); }
uint32_t rearm(int rs1) { return r_type(0x0b, 0, 5, 0, rs1, 0); }
uint32_t abort_insn(int rs1) { return r_type(0x0b, 0, 6, 0, rs1, 0); }
uint32_t claim(int rs1) { return r_type(0x0b, 1, 0, 0, rs1, 0); }
uint32_t give(int rs1, int rs2) { return r_type(0x0b, 1, 1, 0, rs1, rs2); }
uint32_t release(int rs1) { return r_type(0x0b, 1, 2, 0, rs1, 0); }
uint32_t vres(int rd, int clear, int word, int slot) { return r_type(0x0b, 2, clear << 4 | word << 2 | slot, rd, 0, 0); }
uint32_t setdesc(int index, int rs1, int rs2) { return r_type(0x2b, 0, index, 0, rs1, rs2); }
uint32_t setparam(int index, int rs1) { return r_type(0x2b, 1, index, 0, rs1, 0); }
uint32_t loop(int level, int rs1, int offset) { return i_type(0x5b, level, 0, rs1, offset); }
uint32_t issue(int unit, int op, int slot, int mask) { return r_type(0x7b, unit, op, slot, mask, 0); }

// register numbers
constexpr int zero = 0, ra = 1, t0 = 5, t1 = 6, t2 = 7, s0 = 8, s1 = 9, a0 = 10, a1 = 11, a2 = 12, a3 = 13;

// li for any value
void li(std::vector<uint32_t> &code, int rd, uint32_t value) {
  const uint32_t low = value & 0xfff;
  uint32_t high = value - (low >= 0x800 ? low - 0x1000 : low);
  code.push_back(lui(rd, high));
  code.push_back(addi(rd, rd, static_cast<int>(low >= 0x800 ? low - 0x1000 : low)));
}

// =============================================================================
// Harness
// =============================================================================

struct Bench {
  ak::Model model;

  void place(int ctx, int group, uint32_t pc, const std::vector<uint32_t> &code) {
    for (size_t i = 0; i < code.size(); ++i) model.write_word(pc + 4 * static_cast<uint32_t>(i), code[i]);
    model.apb_write(0x20108 + 0x40 * ctx, pc, 0xf);
    model.apb_write(0x2010c + 0x40 * ctx, 0x11000, 0xf);
    model.apb_write(0x20110 + 0x40 * ctx, group, 0xf);
    model.apb_write(0x20100 + 0x40 * ctx, 1, 0xf);
  }

  // Runs a context until it leaves; returns the outcome of the last step
  ak::Step run(int ctx, int limit = 1000) {
    ak::Step step;
    for (int n = 0; n < limit; ++n) {
      step = model.execute(ctx, true, nullptr);
      if (step.kind != ak::Step::kRetired || step.stop) return step;
    }
    return step;
  }

  // Retires the next instruction of a context through the checking path
  int retire_next(int ctx, const std::function<void(ak::Retire &)> &edit = nullptr) {
    ak::Model copy = model;
    ak::Step step = copy.execute(ctx, true, nullptr);
    ak::Retire seen = step.rec;
    if (edit) edit(seen);
    return model.retire(ctx, seen);
  }
};

uint32_t desc0(int base, int step, int count) {
  return static_cast<uint32_t>(base) | static_cast<uint32_t>(step & 0x7ff) << 10 | static_cast<uint32_t>(count & 0x7ff) << 21;
}

uint32_t desc1(int lo, int hi, int bank, int mode, int dir) {
  return static_cast<uint32_t>(lo) | static_cast<uint32_t>(hi) << 10 | static_cast<uint32_t>(bank) << 20 |
         static_cast<uint32_t>(mode) << 24 | static_cast<uint32_t>(dir) << 27;
}

// =============================================================================
// Tests
// =============================================================================

void test_loops() {
  Bench b;
  std::vector<uint32_t> code;
  code.push_back(addi(a0, zero, 4));
  code.push_back(loop(0, a0, 8));      // body: next two instructions
  code.push_back(addi(s0, s0, 1));
  code.push_back(addi(s1, s1, 2));
  code.push_back(addi(a0, zero, 3));
  code.push_back(addi(a1, zero, 2));
  code.push_back(loop(0, a0, 12));     // outer: loop 1, x, y
  code.push_back(loop(1, a1, 8));      // inner: x, y, shared end
  code.push_back(addi(t0, t0, 1));
  code.push_back(addi(t1, t1, 1));
  code.push_back(addi(a0, zero, 1));
  code.push_back(loop(0, a0, 4));      // count 1 runs once
  code.push_back(addi(t2, t2, 1));
  code.push_back(addi(a0, zero, 3));
  code.push_back(loop(1, a0, 8));      // yield at the end address
  code.push_back(addi(a2, a2, 5));
  code.push_back(yield());
  code.push_back(abort_insn(zero));
  b.place(0, 0, 0x100, code);
  b.run(0);
  const ak::Context &c = b.model.context(0);
  check(c.x[s0] == 4 && c.x[s1] == 8, "loop: count 4 runs the body four times");
  check(c.x[t0] == 6 && c.x[t1] == 6, "loop: nested loops sharing an end run 3 x 2 times");
  check(c.x[t2] == 1, "loop: count 1 runs once");
  check(c.x[a2] == 15, "loop: yield at the end address loops");
}

void test_ownership() {
  Bench b;
  std::vector<uint32_t> code;
  code.push_back(addi(a0, zero, 3));
  code.push_back(claim(a0));
  code.push_back(addi(a1, zero, 1));
  code.push_back(give(a0, a1));
  code.push_back(post(a1));
  code.push_back(claim(a0));            // bank 3 now belongs to group 1
  b.place(0, 0, 0x100, code);
  b.place(1, 1, 0x200, {abort_insn(zero)});
  ak::Step step = b.run(0);
  check(step.kind == ak::Step::kFaulted && step.fault == ak::kFaultBankOwner && step.fault_value == 3,
        "ownership: claim of an owned bank is BANK_OWNER");
  check(b.model.bank_owner(3) == (ak::Owner{ak::kOwnGroup, 1}), "ownership: give hands the bank over");
  check(b.model.context(1).pending >> ak::kEvBank & 1, "ownership: give posts BANK to the receiver");
  check(b.model.context(0).pending >> ak::kEvBank & 1, "ownership: claim posts BANK to the claimer");
  check(b.model.context(1).pending >> ak::kEvSw & 1, "post: SW event reaches context 1");

  // scalar access by the new owner and by the old one
  Bench c;
  std::vector<uint32_t> owner;
  owner.push_back(addi(a0, zero, 5));
  owner.push_back(claim(a0));
  li(owner, t0, 0x85010);
  owner.push_back(addi(a1, zero, 77));
  owner.push_back(sw(a1, t0, 0));
  owner.push_back(lw(a2, t0, 0));
  owner.push_back(release(a0));
  owner.push_back(lw(a3, t0, 0));
  c.place(0, 2, 0x100, owner);
  step = c.run(0);
  check(c.model.context(0).x[a2] == 77, "scalar: owner reads its store");
  check(step.kind == ak::Step::kFaulted && step.fault == ak::kFaultScalar && step.fault_value == 0x85010,
        "scalar: access after release is SCALAR");
  check(c.model.bank_owner(5).kind == ak::kOwnFree, "ownership: release returns the bank home");
}

void test_job() {
  Bench b;
  for (int k = 0; k < 8; ++k) {
    b.model.write_word(0x80000 + 4 * k, 0x00004000);               // 1.0 at Q2.14 in bank 0
    b.model.write_word(0x81000 + 4 * k, 0x00020000u | (k + 1));    // (k+1, 2) in bank 1
  }
  std::vector<uint32_t> code;
  for (int bank = 0; bank < 3; ++bank) {
    code.push_back(addi(a0, zero, bank));
    code.push_back(claim(a0));
  }
  li(code, a0, desc0(0, 0, 8));
  li(code, a1, desc1(0, 1023, 0, 0, 0));
  code.push_back(setdesc(0, a0, a1));
  li(code, a1, desc1(0, 1023, 1, 0, 0));
  code.push_back(setdesc(1, a0, a1));
  li(code, a1, desc1(0, 1023, 2, 0, 1));
  code.push_back(setdesc(2, a0, a1));
  code.push_back(addi(a0, zero, 14));
  code.push_back(setparam(0, a0));
  code.push_back(issue(0, 4, 2, 7));    // VMUL into slot 2
  code.push_back(addi(a0, zero, 1));
  code.push_back(vwait(a0));
  code.push_back(vres(s0, 1, 0, 2));
  code.push_back(vres(s1, 0, 0, 2));
  code.push_back(abort_insn(zero));
  b.place(0, 4, 0x100, code);

  ak::Step step = b.run(0);
  check(step.kind == ak::Step::kRetry, "job: vwait waits for the completion");
  check(b.model.context(0).outstanding[0] == 1, "job: issue counts one outstanding job");
  check(b.model.complete(0, 0, 2, ak::kCplDone, 0, 0) == 0, "job: VMUL completion matches: " + b.model.error());
  check(b.model.read_word(0x82000 + 4 * 5) == 0x00020006u, "job: VMUL lane 5 is (6, 2)");
  step = b.run(0);
  const ak::Context &c = b.model.context(0);
  check(c.x[s0] == 0x80000000u && c.x[s1] == 0, "job: vres returns the status word and clears valid");
  check(c.pending >> ak::kEvJob & 1, "job: completion posts JOB");

  // a wrong completion is reported
  Bench d;
  std::vector<uint32_t> twice;
  twice.push_back(addi(a0, zero, 6));
  twice.push_back(claim(a0));
  li(twice, a0, desc0(0, 0, 8));
  li(twice, a1, desc1(0, 1023, 6, 0, 0));
  twice.push_back(setdesc(0, a0, a1));
  twice.push_back(setdesc(1, a0, a1));
  twice.push_back(issue(0, 2, 0, 3));
  d.place(0, 4, 0x100, twice);
  step = d.run(0);
  check(step.kind == ak::Step::kFaulted && step.fault == ak::kFaultBankTwice && step.fault_value == 6,
        "job: one bank in two descriptors is BANK_TWICE");

  // a slot without a stream port is an illegal instruction at issue
  const int portless[][2] = {{0, 8}, {2, 8}, {3, 4}, {4, 8}, {5, 2}};
  for (const auto &unit_slot : portless) {
    Bench e;
    e.model.set_option("units_built", 0x3f);
    const uint32_t bad = issue(unit_slot[0], 1, 0, unit_slot[1]);
    e.place(0, 4, 0x100, {bad});
    step = e.run(0);
    check(step.kind == ak::Step::kFaulted && step.fault == ak::kFaultIllegal && step.fault_value == bad,
          "job: unit " + std::to_string(unit_slot[0]) + " mask " + std::to_string(unit_slot[1]) +
              " names a slot without a port and is ILLEGAL");
  }
}

void test_retire_checks() {
  Bench b;
  b.model.apb_write(0x20404, 0x10, 0xf);   // group 0 priority 1
  b.model.apb_write(0x20424, 0x00, 0xf);   // group 1 priority 0
  b.place(0, 0, 0x100, {addi(a0, zero, 1), addi(a0, zero, 2), yield(), addi(a0, zero, 3), addi(a0, zero, 4)});
  b.place(1, 1, 0x200, {addi(a0, zero, 9), addi(a0, zero, 8), yield()});

  check(b.retire_next(0) == 0, "retire: first record matches");
  check(b.retire_next(0, [](ak::Retire &r) { r.rd_value ^= 1; }) == 1, "retire: wrong rd value is reported");
  check(b.retire_next(0) == 0, "retire: yield matches");
  check(b.retire_next(1) == 1, "retire: switch to a lower-ranked context after a yield is reported");
  // a leave that no CTX_CTRL write explains is reported once the write's
  // lag has passed
  check(b.retire_next(0) == 0, "retire: switch without a yield or wait is held for a late HALT");
  b.model.set_time(b.model.time() + ak::kCtrlLag + 1);
  check(b.retire_next(0) == 1, "retire: switch without a yield or wait is reported after the lag");

  // a STEP whose record comes before the model is told of the write, and a
  // HALT of a running context that leaves before the write is seen
  Bench t;
  t.place(0, 0, 0x100, {addi(a0, zero, 1), addi(a0, zero, 2), addi(a0, zero, 3)});
  t.place(1, 1, 0x200, {addi(a1, zero, 1), addi(a1, zero, 2), addi(a1, zero, 3), addi(a1, zero, 4)});
  t.model.apb_write(0x20100, 2, 0xf);      // context 0 halted before it runs
  t.model.set_time(ak::kHaltPicked + 1);
  check(t.retire_next(1) == 0, "step: context 1 runs");
  check(t.retire_next(0) == 0, "step: the stepped record comes before the STEP write");
  t.model.set_time(ak::kHaltPicked + 3);
  check(t.retire_next(1) == 0, "step: context 1 runs again");
  t.model.apb_write(0x20100, 8, 0xf);
  check(t.model.context(0).state == ak::kHalted, "step: the late STEP leaves context 0 HALTED after one record");

  Bench h;
  h.place(0, 0, 0x100, {addi(a0, zero, 1), addi(a0, zero, 2), addi(a0, zero, 3)});
  h.place(1, 1, 0x200, {addi(a1, zero, 1), addi(a1, zero, 2)});
  check(h.retire_next(0) == 0 && h.retire_next(0) == 0, "halt: context 0 runs");
  h.model.set_time(3);
  check(h.retire_next(1) == 0, "halt: context 1 retires after context 0 left with no reason seen yet");
  h.model.apb_write(0x20100, 2, 0xf);
  check(h.model.context(0).state == ak::kHalted, "halt: the late HALT explains the leave");

  // a HALT of a context the model holds READY, whose records follow because
  // the design had already picked it
  Bench r;
  r.place(0, 0, 0x100, {addi(a0, zero, 1), addi(a0, zero, 2), wait(zero, zero)});
  r.place(1, 1, 0x200, {addi(a1, zero, 1), addi(a1, zero, 2)});
  r.model.apb_write(0x20100, 2, 0xf);
  check(r.retire_next(0) == 0 && r.retire_next(0) == 0, "halt of a picked context: its records run on");
  r.model.set_time(4);
  check(r.retire_next(1) == 0, "halt of a picked context: it leaves at its wait");
  check(r.model.context(0).state == ak::kHalted, "halt of a picked context: HALTED when it leaves");
  r.model.set_time(30);
  check(r.retire_next(1) == 0, "halt of a picked context: nothing held to report: " + r.model.error());
  h.model.set_time(20);
  check(h.retire_next(1) == 0, "halt: nothing is left to report: " + h.model.error());

  // a yield that keeps the controller although a higher-ranked context has
  // long been READY
  Bench y;
  y.model.apb_write(0x20424, 0x10, 0xf);   // group 1 outranks group 0
  y.place(0, 0, 0x100, {yield(), addi(a0, zero, 1), yield(), addi(a0, zero, 2)});
  y.place(1, 1, 0x200, {addi(a3, zero, 3)});
  y.model.set_time(10);
  check(y.retire_next(0) == 0 && y.retire_next(0) == 0, "pick: continuing soon after START is accepted");
  y.model.set_time(100);
  check(y.retire_next(0) == 0, "pick: second yield");
  check(y.retire_next(0) == 1, "pick: continuing past a long-READY higher-ranked context is reported");

  // a divide retires after a younger instruction of its context and after
  // an instruction of another context
  Bench d;
  const uint32_t divide = r_type(0x33, 4, 1, s0, a0, a1);
  d.place(0, 0, 0x100, {addi(a0, zero, 100), addi(a1, zero, 7), divide, addi(a2, zero, 1), yield()});
  d.model.apb_write(0x20424, 0x10, 0xf);   // group 1 outranks group 0
  d.place(1, 1, 0x200, {addi(a3, zero, 2)});
  check(d.retire_next(0) == 0 && d.retire_next(0) == 0, "divide: operands");
  ak::Retire later{0x10c, addi(a2, zero, 1), true, a2, 1, false, 0, 0, 0};
  check(d.model.retire(0, later) == 0, "divide: younger instruction first: " + d.model.error());
  check(d.retire_next(0) == 0, "divide: yield");
  ak::Retire other{0x200, addi(a3, zero, 2), true, a3, 2, false, 0, 0, 0};
  check(d.model.retire(1, other) == 0, "divide: other context runs: " + d.model.error());
  ak::Retire quotient{0x108, divide, true, s0, 14, false, 0, 0, 0};
  check(d.model.retire(0, quotient) == 0, "divide: quotient record arrives last: " + d.model.error());
  quotient.rd_value = 15;
  check(d.model.retire(0, quotient) == 1, "divide: a second record of it is reported");
}

void test_wait_events() {
  Bench b;
  b.place(0, 0, 0x100, {addi(a0, zero, 0x90), wait(a1, a0), wait(a2, a0), wait(a3, a0)});
  check(b.retire_next(0) == 0, "wait: mask");
  b.model.apb_write(0x2001c, 1, 0xf);        // POST: SW to context 0
  b.model.post_group(0, ak::kEvJob);
  ak::Retire first{0x104, wait(a1, a0), true, a1, 0x80, false, 0, 0, 0};
  check(b.model.retire(0, first) == 0, "wait: design took SW before JOB arrived");
  ak::Retire second{0x108, wait(a2, a0), true, a2, 0x90, false, 0, 0, 0};
  check(b.model.retire(0, second) == 1, "wait: an event taken twice is reported");
  check(!(b.model.context(0).pending >> ak::kEvJob & 1), "wait: JOB taken after the report");
  ak::Retire third{0x10c, wait(a3, a0), true, a3, 0x10, false, 0, 0, 0};
  check(b.model.retire(0, third) == 1, "wait: nothing pending is reported");
}

void test_timers() {
  Bench b;
  b.place(0, 3, 0x100, {yield()});
  b.model.set_time(10);
  b.model.apb_write(0x20814, 50, 0xf);              // timer 1 period 50
  b.model.apb_write(0x20810, 0x0301, 0xf);          // one-shot, group 3
  b.model.set_time(59);
  check(!(b.model.context(0).pending >> (ak::kEvTimer0 + 1) & 1), "timer: not yet expired");
  b.model.set_time(60);
  uint32_t ctrl = 0;
  b.model.apb_read(0x20810, ctrl);
  check(ctrl == 0x0300, "timer: one-shot clears ENABLE at its expiry");
  b.model.set_time(61);
  check(!(b.model.context(0).pending >> (ak::kEvTimer0 + 1) & 1), "timer: event not pending one cycle after expiry");
  b.model.set_time(62);
  check(b.model.context(0).pending >> (ak::kEvTimer0 + 1) & 1, "timer: TIMER1 pending two cycles after expiry");
  b.model.apb_write(0x20800, 0x0303, 0xf);          // timer 0 periodic, period 0 acts as 1
  b.model.context_mut(0).pending = 0;
  b.model.set_time(65);
  check(b.model.context(0).pending >> ak::kEvTimer0 & 1, "timer: periodic with period one");

  // a wait that takes TIMER0 while the next expiry has just posted it again
  // leaves the bit pending, for the next wait to take or not
  Bench w;
  w.place(0, 3, 0x100, {addi(a0, zero, 0x100), wait(a1, a0), wait(a1, a0)});
  check(w.retire_next(0) == 0, "timer wait: set-up");
  w.model.apb_write(0x20804, 74, 0xf);
  w.model.apb_write(0x20800, 0x0303, 0xf);
  w.model.set_time(76);
  w.model.set_time(150);
  check(w.retire_next(0) == 0, "timer wait: first wait takes TIMER0: " + w.model.error());
  check(w.model.context(0).pending >> ak::kEvTimer0 & 1, "timer wait: the repost of 150 stays pending");
  check(w.retire_next(0) == 0, "timer wait: the next wait may take it at once: " + w.model.error());
}

void test_abort() {
  // group 1 holds bank 7 behind a running job and releases it; group 2
  // claims it and queues a job; group 2 is aborted
  Bench b;
  std::vector<uint32_t> n_code;
  n_code.push_back(addi(a0, zero, 7));
  n_code.push_back(claim(a0));
  li(n_code, a0, desc0(0, 0, 4));
  li(n_code, a1, desc1(0, 1023, 7, 0, 0));
  n_code.push_back(setdesc(0, a0, a1));
  n_code.push_back(setdesc(1, a0, a1));
  n_code.push_back(issue(0, 2, 0, 1));
  n_code.push_back(addi(a0, zero, 7));
  n_code.push_back(release(a0));
  n_code.push_back(vwait(a0));
  b.place(0, 1, 0x100, n_code);
  std::vector<uint32_t> g_code;
  g_code.push_back(addi(a0, zero, 7));
  g_code.push_back(claim(a0));
  li(g_code, a0, desc0(0, 0, 4));
  li(g_code, a1, desc1(0, 1023, 7, 0, 0));
  g_code.push_back(setdesc(0, a0, a1));
  g_code.push_back(issue(0, 2, 1, 1));
  g_code.push_back(wait(zero, zero));
  b.place(1, 2, 0x300, g_code);
  b.model.apb_write(0x20114 + 0x40, 1u << ak::kEvSw, 0xf);

  b.run(0);
  ak::Step step = b.run(1);
  check(step.kind == ak::Step::kRetry && b.model.context(1).outstanding[0] == 1,
        "abort: group 2 issues behind group 1");
  check(b.model.owner_final(7) == (ak::Owner{ak::kOwnGroup, 2}), "abort: final owner is the claimer");
  b.model.abort_group(2, ak::kCauseSw);
  check(b.model.owner_final(7).kind == ak::kOwnFree, "abort: the pending claim will go home");
  check(b.model.complete(0, 0, 0, ak::kCplRefused, 0, 0) == 0, "abort: group 1 job, DOT without B, is refused and completes: " + b.model.error());
  check(b.model.bank_owner(7).kind == ak::kOwnFree, "abort: bank ends FREE after release and void claim");
  const ak::Context &g = b.model.context(1);
  check(g.state == ak::kWaiting && g.pc == 0x300 && g.wait_mask == (1u << ak::kEvSw),
        "abort: context restarts WAITING at CTX_PC with CTX_WAKE");
  check(g.outstanding[0] == 0 && g.x[a0] == 0 && g.x[2] == 0x11000, "abort: counts and registers cleared");
  check(b.model.group(2).epoch == 1 && b.model.group(2).aborts == 1, "abort: epoch advanced and counted");
}

void test_fault_abort() {
  Bench b;
  b.model.apb_write(0x204a4, 0x10, 0xf);   // group 5 outranks group 0
  b.place(0, 5, 0x100, {addi(a0, zero, 1), addi(a1, zero, 2), 0x00000000u});
  b.place(1, 0, 0x200, {addi(a3, zero, 3), addi(a3, zero, 4)});
  check(b.retire_next(0) == 0 && b.retire_next(0) == 0, "fault: instructions before the fault");
  check(b.model.abort_seen(5, ak::kCauseFault) == 0, "fault: sequence starts: " + b.model.error());
  check(b.retire_next(1) == 0, "fault: another context runs while the group is parked: " + b.model.error());
  check(b.model.abort_end(5) == 0, "fault: restart: " + b.model.error());
  const ak::Context &c = b.model.context(0);
  check(c.fault.cause == ak::kFaultIllegal && c.fault.pc == 0x108 && c.fault.value == 0,
        "fault: ILLEGAL recorded with its PC and instruction bits");
  check(c.pc == 0x100 && c.state == ak::kWaiting && c.x[a0] == 0, "fault: context restarted");
  check(b.model.abort_seen(0, ak::kCauseSw) == 0 && b.model.abort_end(0) == 1,
        "abort: a software abort nobody requested is reported");

  // an ebreak of the only running context shows when its registers are read
  Bench e;
  e.place(0, 2, 0x100, {addi(a0, zero, 1), 0x00100073u});
  check(e.retire_next(0) == 0, "ebreak: instruction before it");
  e.model.set_time(100);
  uint32_t cause = 0;
  check(e.model.apb_read(0x20120, cause) == 0 && cause == ak::kFaultEbreak, "ebreak: CTX_FAULT_CAUSE reads 7");
  check(e.model.context(0).state == ak::kHalted, "ebreak: context HALTED");

  // a context that left at a wait with nothing pending is halted and
  // restarted by CTX_CTRL without a later record
  Bench w;
  w.place(0, 2, 0x100, {addi(a0, zero, 1), wait(zero, zero)});
  check(w.retire_next(0) == 0, "halt at wait: instruction before it");
  w.model.set_time(100);
  w.model.apb_write(0x20100, 2, 0xf);
  check(w.model.context(0).state == ak::kHalted, "halt at wait: HALT takes a waiting context at once");
  w.model.apb_write(0x20108, 0x100, 0xf);
  w.model.apb_write(0x20100, 1, 0xf);
  check(w.model.context(0).state == ak::kReady && w.model.context(0).pc == 0x100,
        "halt at wait: START restarts it at CTX_PC");
  check(w.retire_next(0) == 0, "halt at wait: first record after START: " + w.model.error());

  // HALT while the model still holds the context RUNNING at a wait, then
  // RESUME: the pending halt takes it when it is settled, and RESUME lets it
  // re-execute the wait
  Bench h;
  h.place(0, 2, 0x100, {addi(a0, zero, 1 << ak::kEvSw), wait(a1, a0), addi(a2, zero, 2)});
  check(h.retire_next(0) == 0, "halt then resume: instruction before the wait");
  h.model.set_time(5);
  h.model.apb_write(0x20100, 2, 0xf);
  h.model.set_time(60);
  h.model.apb_write(0x20100, 4, 0xf);
  check(h.model.context(0).state == ak::kReady, "halt then resume: the context is READY again");
  h.model.post_context(0, ak::kEvSw);
  const int resumed = h.retire_next(0);
  check(resumed == 0, "halt then resume: the wait retires: " + h.model.error());
}

void test_capture() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);   // channel 0: port 0, group 3
  b.model.apb_write(0x20908, 0x9, 0xf);      // ring bank 9
  b.model.apb_write(0x2090c, 4, 0xf);        // keep 4 samples of history
  b.model.apb_write(0x20900, 1, 0xf);
  check(b.model.channel(0).state == ak::kChanArmed, "capture: enable arms the channel");
  int i_value[5] = {};
  int q_value[5] = {};
  for (int n = 0; n < 10; ++n) {
    i_value[0] = n;
    q_value[0] = -n;
    b.model.sample_cycle(1, i_value, q_value);
  }
  check(b.model.bank_word(9, 3) == ((3u << 4) | ((static_cast<uint32_t>(-3) & 0xfff) << 20)),
        "capture: sample 3 left-justified");
  b.place(0, 3, 0x100, {abort_insn(zero)});
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  check(ch.state == ak::kChanTriggered && ch.trig == 10 && ch.base == 6 && ch.fill == 4,
        "capture: trigger keeps four samples of history");
  check(b.model.context(0).pending >> ak::kEvDetect0 & 1, "capture: DETECT0 posted to the packet group");
  check(b.model.group(3).armed, "capture: detect arms the packet group");
  for (int n = 0; n < 1030; ++n) b.model.sample_cycle(1, i_value, q_value);
  check(ch.fill == 1024 && ch.drop == 10, "capture: full ring drops and counts");
  b.model.apb_write(0x20918, 6 + 100, 0xf);
  check(ch.fill == 924 && ch.base == 106, "capture: release frees space");

  // the packet group gives the ring back and the channel overwrites again
  b.place(1, 3, 0x200, {addi(a0, zero, 9), release(a0), abort_insn(zero)});
  b.run(1);
  check(b.model.bank_owner(9) == (ak::Owner{ak::kOwnChan, 0}), "capture: release returns the ring bank");
  check(ch.state == ak::kChanArmed && ch.fill == 1024, "capture: ring back, channel ARMED with FILL = INTACT");
}

// A false detect is aborted while a real trigger is held; the held trigger
// is applied after the abort, with the deadline armed
void test_held_trigger() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20460, 5000, 0xf);     // group 3 relative deadline
  b.model.apb_write(0x20900, 1, 0xf);
  b.place(0, 3, 0x100, {abort_insn(zero)});
  int i_value[5] = {};
  int q_value[5] = {};
  auto samples = [&](int count) {
    for (int n = 0; n < count; ++n) b.model.sample_cycle(1, i_value, q_value);
  };
  samples(10);
  b.model.set_time(10);
  b.model.apb_write(0x20914, 1, 0xf);
  samples(5);
  b.model.set_time(20);
  b.model.apb_write(0x20914, 1, 0xf);
  samples(3);
  const ak::Channel &ch = b.model.channel(0);
  check(ch.held && ch.age == 3, "held trigger: held in TRIGGERED and aged");
  b.model.apb_write(0x2047c, 4, 0xf);        // GRP_CMD ABORT of group 3
  b.model.set_time(100);
  check(b.model.abort_seen(3, ak::kCauseSw) == 0, "held trigger: abort starts");
  check(ch.abort_wait && ch.state == ak::kChanTriggered, "held trigger: channel waits for the abort");
  check(b.model.abort_end(3) == 0, "held trigger: abort ends: " + b.model.error());
  check(ch.state == ak::kChanTriggered && ch.trig == 15 && ch.base == 11 && ch.fill == 7 && !ch.held,
        "held trigger: applied with AGE and PRE");
  check(b.model.context(0).pending >> ak::kEvDetect0 & 1, "held trigger: DETECT0 after the abort");
  check(b.model.group(3).armed && b.model.group(3).deadline == 5100, "held trigger: deadline armed");
}

void test_agen() {
  ak::Model m;
  std::vector<uint32_t> addr;
  int n = m.agen(desc0(1022, 1, 8), desc1(1020, 3, 0, ak::kModeCircular, 0), addr);
  check(n == 8 && addr[0] == 1022 && addr[1] == 1023 && addr[2] == 0 && addr[5] == 3 && addr[6] == 1020,
        "agen: circular window wraps at the bank edge");
  n = m.agen(desc0(0, 3, 8), desc1(0, 1023, 0, ak::kModeBitRev, 0), addr);
  check(n == 8 && addr[1] == 4 && addr[3] == 6 && addr[6] == 3, "agen: bit-reversed over 3 bits");
  n = m.agen(desc0(64, 2 | 1 << 3, 16), desc1(0, 1023, 0, ak::kModeFft, 0), addr);
  check(n == 16 && addr[0] == 64 && addr[1] == 68 && addr[4] == 65 && addr[5] == 69, "agen: FFT stage p = 1");
  n = m.agen(desc0(0, 2 | 1 << 6, 16), desc1(0, 1023, 0, ak::kModeFft, 0), addr);
  check(n == 16 && addr[1] == 4 && addr[4] == 1 && addr[6] == 9, "agen: FFT stage 0 digit-reversed");
  n = m.agen(desc0(10, static_cast<uint32_t>(-3) & 0x7ff, 6), desc1(0, 1023, 0, ak::kModeStrided, 0), addr);
  check(n == -5, "agen: negative stride leaves the bank at element 4");
  n = m.agen(desc0(0, 0, 8), desc1(0, 5, 0, ak::kModeLinear, 0), addr);
  check(n == -7, "agen: window hi faults element 6");
  n = m.agen(desc0(0, 11, 8), desc1(0, 1023, 0, ak::kModeBitRev, 0), addr);
  check(n == -1, "agen: argument out of range faults element 0");
  n = m.agen(desc0(0, 0, 0), desc1(0, 1023, 0, ak::kModeLinear, 0), addr);
  check(n == 1024, "agen: count 0 means 1024");
}

}  // namespace

void test_abort_set() {
  // group 1 runs a job on bank 3 and queues a give of it to group 2; group 2
  // holds bank 5; group 3 runs a job on bank 6. Groups 1 and 2 are killed
  // by one sequence.
  Bench b;
  auto holder = [](int bank, int receiver, bool job) {
    std::vector<uint32_t> code;
    code.push_back(addi(a0, zero, bank));
    code.push_back(claim(a0));
    if (job) {
      li(code, a1, desc0(0, 0, 4));
      li(code, a2, desc1(0, 1023, bank, 0, 0));
      code.push_back(setdesc(0, a1, a2));
      code.push_back(setdesc(1, a1, a2));
      code.push_back(issue(0, 2, 0, 1));
    }
    if (receiver >= 0) {
      code.push_back(addi(a1, zero, receiver));
      code.push_back(give(a0, a1));
    }
    code.push_back(wait(zero, zero));
    return code;
  };
  b.place(0, 1, 0x100, holder(3, 2, true));
  b.place(1, 2, 0x300, holder(5, -1, false));
  b.place(2, 3, 0x500, holder(6, -1, true));
  b.run(0);
  b.run(1);
  b.run(2);
  check(b.model.owner_final(3) == (ak::Owner{ak::kOwnGroup, 2}), "abort set: give to group 2 is pending");

  int causes[ak::kGroups] = {};
  causes[1] = ak::kCauseSw;
  causes[2] = ak::kCauseMiss;
  check(b.model.abort_seen_set(0x6, causes) == 1, "abort set: a miss of an unarmed group is reported");
  check(b.model.aborting() == 0x6, "abort set: both groups in the sequence");
  check(b.model.bank_owner(3).kind == ak::kOwnFree && b.model.bank_owner(5).kind == ak::kOwnFree,
        "abort set: a give between two killed groups goes home, and held banks return");
  check(b.model.bank_owner(6) == (ak::Owner{ak::kOwnGroup, 3}), "abort set: group 3 keeps its bank");
  check(b.model.group(1).epoch == 1 && b.model.group(2).epoch == 1 && b.model.group(3).epoch == 0,
        "abort set: epochs of the set advance together");
  check(b.model.abort_seen(2, ak::kCauseSw) == 1, "abort set: a group already in a sequence is reported");
  check(b.model.complete(0, 0, 0, ak::kCplDone, 0, 0) == 1, "abort set: a completion of a dropped job is reported");
  const int group3 = b.model.complete(0, 2, 0, ak::kCplRefused, 0, 0);
  check(group3 == 0, "abort set: group 3 job completes: " + b.model.error());
  b.model.abort_end(1);
  b.model.abort_end(2);
  check(b.model.aborting() == 0, "abort set: both groups restarted");
  check(b.model.group(1).aborts == 1 && b.model.group(2).aborts == 1 && b.model.group(2).last_cause == ak::kCauseMiss,
        "abort set: each group counts its aborts and keeps its cause");
  check(b.model.context(0).state == ak::kWaiting && b.model.context(0).pc == 0x100 &&
        b.model.context(1).pc == 0x300 && b.model.context(2).outstanding[0] == 0,
        "abort set: contexts of the set restart, the other context goes on");
}

void test_two_units() {
  // one context keeps jobs on both MAC clusters; slot 2 is named by both
  Bench b;
  b.model.set_option("units_built", 0x3);
  for (int k = 0; k < 4; ++k) {
    b.model.write_word(0x80000 + 4 * k, 0x00004000);
    b.model.write_word(0x81000 + 4 * k, 0x00010000u | (k + 1));
  }
  std::vector<uint32_t> code;
  for (int bank = 0; bank < 4; ++bank) {
    code.push_back(addi(a0, zero, bank));
    code.push_back(claim(a0));
  }
  li(code, a0, desc0(0, 0, 4));
  li(code, a1, desc1(0, 1023, 0, 0, 0));
  code.push_back(setdesc(0, a0, a1));
  li(code, a1, desc1(0, 1023, 1, 0, 0));
  code.push_back(setdesc(1, a0, a1));
  li(code, a1, desc1(0, 1023, 2, 0, 1));
  code.push_back(setdesc(2, a0, a1));
  code.push_back(addi(a0, zero, 14));
  code.push_back(setparam(0, a0));
  code.push_back(issue(0, 4, 0, 7));    // VMUL on CMAC0 into slot 0
  li(code, a1, desc1(0, 1023, 3, 0, 1));
  code.push_back(setdesc(2, a0, a1));
  code.push_back(issue(1, 2, 1, 3));    // DOT on CMAC1 into slot 1
  code.push_back(issue(0, 2, 2, 3));    // DOT on CMAC0 into slot 2
  code.push_back(issue(1, 2, 2, 3));    // DOT on CMAC1 into slot 2
  code.push_back(addi(a0, zero, 3));
  code.push_back(vwait(a0));
  code.push_back(vres(s0, 0, 0, 0));
  code.push_back(vres(s1, 0, 0, 1));
  code.push_back(vres(a2, 0, 0, 2));
  code.push_back(vres(a3, 0, 1, 1));
  b.place(0, 1, 0x100, code);

  ak::Step step = b.run(0);
  check(step.kind == ak::Step::kRetry && b.model.context(0).outstanding[0] == 2 &&
        b.model.context(0).outstanding[1] == 2, "two units: two jobs outstanding on each cluster");

  // DOT of (1.0) against (k+1, 1) for k = 0..3 at shift 14 is (10, 4)
  const uint32_t dot = 0x0004000a;
  ak::Model copy = b.model;
  const int first = copy.complete(1, 0, 1, ak::kCplDone, dot, 0);
  check(first == 1, "two units: CMAC1 cannot complete ahead of the older job on its banks");
  check(b.model.complete(0, 0, 0, ak::kCplDone, 0, 0) == 0, "two units: CMAC0 VMUL: " + b.model.error());
  check(b.model.complete(1, 0, 1, ak::kCplDone, dot, 0) == 0, "two units: CMAC1 DOT: " + b.model.error());
  check(b.model.complete(0, 0, 2, ak::kCplDone, dot, 0) == 0, "two units: CMAC0 DOT: " + b.model.error());
  check(b.model.complete(1, 0, 2, ak::kCplDone, dot, 0) == 0, "two units: CMAC1 DOT in one cycle with CMAC0: " +
        b.model.error());
  check(b.model.complete(1, 0, 2, ak::kCplDone, dot, 0) == 1, "two units: a third completion is reported");
  step = b.run(0);
  const ak::Context &c = b.model.context(0);
  check(c.x[s0] == 0x80000000u && c.x[s1] == 0x80000001u, "two units: each slot holds its own unit's record");
  check(c.x[a2] == 0x80000001u, "two units: the slot both name holds the later record, CMAC1's");
  check(c.x[a3] == dot, "two units: CMAC1 result word");
  check(b.model.read_word(0x82000 + 4 * 3) == 0x00010004u, "two units: VMUL on CMAC0 lane 3");

  // status 4 occupies bits 6:4 of the status word
  ak::Slot slot;
  slot.status = (1u << 31) | static_cast<uint32_t>(ak::kCplRefused) << 4 | 3u;
  check(((slot.status >> 4) & 7) == 4 && (slot.status & 7) == 3, "status word: refused status field is 3 bits");
}

void test_dma() {
  // a MOVE into bank 4 completes with JOB and DMA; a second MOVE meets an
  // error response and its group's abort is expected with cause DMA
  Bench b;
  b.model.set_option("units_built", 0x21);
  b.model.sysmem_region(0x40000000, 0x1000);
  for (int k = 0; k < 8; ++k) b.model.sysmem_write(0x40000000 + 4 * k, 0x1000u + k);
  std::vector<uint32_t> code;
  code.push_back(addi(a0, zero, 4));
  code.push_back(claim(a0));
  li(code, a0, desc0(0, 0, 8));
  li(code, a1, desc1(0, 1023, 4, 0, 1));
  code.push_back(setdesc(0, a0, a1));
  li(code, a2, 0x40000000);
  code.push_back(setparam(0, a2));
  code.push_back(issue(5, 0, 1, 1));
  li(code, a2, 0x40000ff0);
  code.push_back(setparam(0, a2));
  code.push_back(issue(5, 0, 2, 1));
  code.push_back(wait(zero, zero));
  b.place(0, 6, 0x100, code);
  b.run(0);
  check(b.model.complete(5, 0, 1, ak::kCplDone, 8, 0) == 0, "dma: MOVE completes with N: " + b.model.error());
  check(b.model.read_word(0x84000 + 4 * 7) == 0x1007u, "dma: system memory word 7 reaches bank 4");
  const uint32_t events = b.model.context(0).pending;
  check((events >> ak::kEvJob & 1) && (events >> ak::kEvDma & 1), "dma: completion posts JOB and DMA");
  ak::Model other = b.model;
  check(other.complete_unit(5) == ak::kCplAborted && other.complete_unit(5) == -1,
        "dma: complete_unit runs the oldest DMA job with the model's result");
  const int second = b.model.complete(5, 0, 2, ak::kCplAborted, 0, 0);
  check(second == 0, "dma: a transfer past the region answers an error: " + b.model.error());
  check(b.model.abort_seen(6, ak::kCauseDma) == 0 && b.model.abort_end(6) == 0,
        "dma: the abort of its group is expected: " + b.model.error());
}

// =============================================================================
// Controller cycle estimate
// =============================================================================

// Steps are built by hand, so the expected cycles follow from the pipeline,
// divider, scalar and register timing of the documents alone
ak::Step made_step(uint32_t insn, uint32_t addr = 0, bool load = false, bool store = false, int size = 4) {
  ak::Step step;
  step.rec.insn = insn;
  step.length = (insn & 3) == 3 ? 4 : 2;
  step.is_load = load;
  step.rec.mem_we = store;
  step.mem_addr = addr;
  step.rec.mem_addr = addr;
  step.mem_size = size;
  return step;
}

void test_timing() {
  ak::CtlTiming timing;
  uint32_t now = 0;
  auto run = [&](int ctx, const ak::Step &step) {
    const uint32_t cost = timing.charge(ctx, step, now);
    now += cost;
    return cost;
  };
  const uint32_t add_t1 = r_type(0x33, 0, 0, t1, t0, t0);
  const uint32_t div_t2 = r_type(0x33, 4, 1, t2, a0, a1);
  const uint32_t mul_s0 = r_type(0x33, 0, 1, s0, a0, a1);

  // DTCM load, then its use, then an independent instruction
  check(run(0, made_step(lw(t0, a0, 0), 0x10040, true)) == 1, "timing: DTCM load costs 1");
  check(run(0, made_step(add_t1)) == 2, "timing: load use stalls 1 cycle");
  check(run(0, made_step(addi(a2, a3, 1))) == 1, "timing: independent ALU costs 1");

  // multiply result used at once
  check(run(0, made_step(mul_s0)) == 1, "timing: multiply costs 1");
  check(run(0, made_step(r_type(0x33, 0, 0, s1, s0, zero))) == 2, "timing: multiply use stalls 1 cycle");

  // a multiply waits in ID until the producers of its operands are in WB
  check(run(0, made_step(addi(a0, a3, 1))) == 1, "timing: ALU before a multiply costs 1");
  check(run(0, made_step(mul_s0)) == 3, "timing: multiply of the result just before stalls 2 cycles");
  check(run(0, made_step(addi(a1, a3, 2))) == 1, "timing: ALU two before a multiply costs 1");
  check(run(0, made_step(addi(a2, a3, 3))) == 1, "timing: independent ALU costs 1");
  check(run(0, made_step(mul_s0)) == 2, "timing: multiply of the result two before stalls 1 cycle");
  check(run(0, made_step(mul_s0)) == 1, "timing: multiply of old operands costs 1");
  check(run(0, made_step(r_type(0x33, 0, 1, s1, s0, a1))) == 3,
        "timing: multiply of the multiply just before stalls 2 cycles");

  // scalar bank read and write, register window local and forwarded
  check(run(0, made_step(lw(t0, a0, 0), 0x83010, true)) == 6, "timing: bank read costs 1 + 5");
  check(run(0, made_step(sw(a3, a0, 0), 0x83010, false, true)) == 4, "timing: bank write costs 1 + 3");
  check(run(0, made_step(lw(a2, a0, 0), 0x2000c, true)) == 2, "timing: TIME read costs 1 + 1");
  check(run(0, made_step(lw(a3, a0, 0), 0x20104, true)) == 4, "timing: CTX_STATUS read costs 1 + 3");

  // divide: the quotient returns 34 cycles after the start, plus one slot
  const uint32_t start = now;
  ak::Step divide = made_step(div_t2);
  divide.is_divide = true;
  check(run(0, divide) == 2, "timing: divide costs its issue and the return slot");
  check(run(0, made_step(addi(a2, a3, 1))) == 1, "timing: independent work goes on beside a divide");
  const uint32_t waited = run(0, made_step(r_type(0x33, 0, 0, s1, t2, zero)));
  check(now == start + 1 + 34 + 1, "timing: a divide dependent issues after the quotient, took " +
        std::to_string(waited));

  // redirects: taken branch and jump cost 2, a branch not taken 1, loop 2
  ak::Step branch = made_step(i_type(0x63, 0, 0, t0, 0));
  branch.taken = true;
  check(run(0, branch) == 2, "timing: taken branch costs 2");
  branch.taken = false;
  check(run(0, branch) == 1, "timing: branch not taken costs 1");
  check(run(0, made_step(loop(0, t0, 16))) == 2, "timing: loop costs 2");

  // a sub-word DTCM store holds the next load one cycle
  check(run(0, made_step(i_type(0x23, 0, 0, a0, 0), 0x10041, false, true, 1)) == 1, "timing: byte store costs 1");
  check(run(0, made_step(lw(a2, a0, 0), 0x10080, true)) == 2, "timing: load after a byte store costs 2");

  // a yield leaves, and the load before it does not stall the next context
  check(run(0, made_step(lw(t0, a0, 0), 0x10040, true)) == 1, "timing: load before yield costs 1");
  ak::Step yield_step = made_step(yield());
  yield_step.yield = true;
  check(run(0, yield_step) == 2, "timing: yield costs 1 + switch 1");
  check(run(1, made_step(add_t1)) == 1, "timing: no load use across a switch");

  // a bank access that must wait for the hand-over retries and leaves
  ak::Step retry = made_step(lw(t0, a0, 0), 0x85000, true);
  retry.kind = ak::Step::kRetry;
  check(run(1, retry) == 5, "timing: bank retry costs 1 + 2 + 1 + switch 1");
  check(timing.instructions == 27, "timing: retired instructions counted");
}

// Interface section 8: instructions of the aborted group that were past
// the squash point retire during the sequence with the group's banks, and a
// claim by another group in the first cycles sees the group as final owner
void test_abort_squash() {
  Bench b;
  std::vector<uint32_t> g_code;
  g_code.push_back(addi(a0, zero, 5));
  g_code.push_back(claim(a0));
  li(g_code, a1, 0x85000);
  li(g_code, t0, 0x600d1234);
  g_code.push_back(sw(t0, a1, 8));
  g_code.push_back(lw(t1, a1, 8));
  b.place(0, 1, 0x100, g_code);
  std::vector<uint32_t> h_code;
  h_code.push_back(addi(a0, zero, 5));
  h_code.push_back(addi(a2, zero, 1));
  h_code.push_back(claim(a0));
  b.place(1, 2, 0x300, h_code);

  uint32_t now = 100;
  b.model.set_time(now);
  for (int i = 0; i < 6; ++i) {
    check(b.retire_next(0) == 0, "squash: setup of group 1: " + b.model.error());
    b.model.set_time(++now);
  }
  check(b.model.bank_owner(5) == (ak::Owner{ak::kOwnGroup, 1}), "squash: group 1 owns bank 5");
  check(b.retire_next(1) == 0 && b.retire_next(1) == 0, "squash: group 2 runs: " + b.model.error());

  // the sequence of group 1 starts while its store and load are in MEM and WB
  b.model.apb_write(0x2043c, 4, 0xf);
  check(b.model.abort_seen(1, ak::kCauseSw) == 0, "squash: abort of group 1 starts: " + b.model.error());
  check(b.model.bank_owner(5).kind == ak::kOwnFree, "squash: bank 5 is sent home in the first cycle");
  b.model.set_time(++now);
  check(b.retire_next(0) == 0, "squash: store of group 1 retires in the sequence: " + b.model.error());
  check(b.retire_next(0) == 0, "squash: load of group 1 retires in the sequence: " + b.model.error());
  check(b.model.bank_word(5, 2) == 0x600d1234, "squash: the store reached bank 5");

  // group 2's claim of bank 5 was checked in EX in the first cycles and
  // faulted, so group 2 is aborted with cause FAULT
  b.model.set_time(++now);
  check(b.model.abort_seen(2, ak::kCauseFault) == 0 && b.model.abort_end(2) == 0,
        "squash: claim of a killed group's bank faults near the first cycle: " + b.model.error());
  check(b.model.context(1).fault.cause == ak::kFaultBankOwner, "squash: group 2 fault record is BANK_OWNER");
  check(b.model.abort_end(1) == 0, "squash: group 1 restarts: " + b.model.error());
}

// Records of a killed group that arrive in its sequence made their EX checks
// before t0, so they see the group's banks and epochs of that time. The
// sequence has dropped the job of such an issue, and its operations take
// effect in ticket order.
void test_abort_past_ex() {
  auto grp_cmd = [](int group) { return 0x2041cu + 0x20u * static_cast<uint32_t>(group); };
  auto bank_addr = [](int bank, int word) { return 0x80000u + 0x1000u * bank + 4u * word; };

  // issue in WB and give in MEM at t0
  Bench b;
  for (int k = 0; k < 8; ++k) {
    b.model.write_word(bank_addr(4, k), 0x00110000u | k);
    b.model.write_word(bank_addr(5, k), 0);
  }
  std::vector<uint32_t> code;
  for (int bank : {4, 5, 7}) {
    code.push_back(addi(a0, zero, bank));
    code.push_back(claim(a0));
  }
  li(code, a0, desc0(0, 0, 8));
  li(code, a1, desc1(0, 1023, 4, 0, 0));
  code.push_back(setdesc(0, a0, a1));
  li(code, a1, desc1(0, 1023, 5, 0, 1));
  code.push_back(setdesc(2, a0, a1));
  code.push_back(addi(a2, zero, 7));
  code.push_back(addi(a3, zero, 3));
  const size_t setup = code.size();
  code.push_back(issue(2, 3, 0, 5));    // CALU COPY bank 4 to bank 5
  code.push_back(give(a2, a3));
  b.place(0, 1, 0x100, code);
  b.place(1, 3, 0x400, {wait(zero, zero)});

  uint32_t now = 100;
  b.model.set_time(now);
  for (size_t i = 0; i < setup; ++i) {
    check(b.retire_next(0) == 0, "past EX: setup of group 1: " + b.model.error());
    b.model.set_time(++now);
  }
  b.model.apb_write(grp_cmd(1), 4, 0xf);
  check(b.model.abort_seen(1, ak::kCauseSw) == 0, "past EX: abort of group 1 starts: " + b.model.error());
  b.model.set_time(++now);
  check(b.retire_next(0) == 0, "past EX: issue of group 1 retires in the sequence: " + b.model.error());
  check(b.model.context(0).outstanding[2] == 0, "past EX: the issued job is not outstanding");
  check(!b.model.word_known(bank_addr(5, 3)) && b.model.word_known(bank_addr(5, 8)),
        "past EX: words of the dropped copy are unknown, others kept");
  b.model.set_time(++now);
  check(b.retire_next(0) == 0, "past EX: give of group 1 retires in the sequence: " + b.model.error());
  check(b.model.bank_owner(7) == (ak::Owner{ak::kOwnGroup, 3}), "past EX: the give reaches group 3");
  check(b.model.context(1).pending >> ak::kEvBank & 1, "past EX: the give posts BANK to group 3");
  check(b.model.complete(2, 0, 0, ak::kCplDone, 0, 0) == 1, "past EX: a completion of the dropped job is reported");
  check(b.model.abort_end(1) == 0, "past EX: group 1 restarts: " + b.model.error());
  check(b.model.bank_owner(4).kind == ak::kOwnFree && b.model.bank_owner(5).kind == ak::kOwnFree &&
            b.model.bank_owner(7) == (ak::Owner{ak::kOwnGroup, 3}),
        "past EX: banks 4 and 5 home, bank 7 kept by group 3");

  // release in WB and a claim of the same bank in MEM at t0, then a claim
  // and a load of a free bank
  Bench c;
  std::vector<uint32_t> again;
  again.push_back(addi(a0, zero, 6));
  again.push_back(claim(a0));
  again.push_back(addi(a1, zero, 8));
  li(again, t0, bank_addr(8, 2));
  const size_t held = again.size();
  again.push_back(release(a0));
  again.push_back(claim(a0));
  again.push_back(claim(a1));
  again.push_back(lw(t1, t0, 0));
  c.model.write_word(bank_addr(8, 2), 0x5eed0008);
  c.place(0, 1, 0x100, again);
  now = 100;
  c.model.set_time(now);
  for (size_t i = 0; i < held; ++i) {
    check(c.retire_next(0) == 0, "past EX: setup of the claims: " + c.model.error());
    c.model.set_time(++now);
  }
  c.model.apb_write(grp_cmd(1), 4, 0xf);
  check(c.model.abort_seen(1, ak::kCauseSw) == 0, "past EX: second abort starts: " + c.model.error());
  for (const char *what : {"release", "claim after the release", "claim of a free bank", "load of the claimed bank"}) {
    c.model.set_time(++now);
    check(c.retire_next(0) == 0, std::string("past EX: ") + what + " retires in the sequence: " + c.model.error());
  }
  check(c.model.context(0).x[t1] == 0x5eed0008, "past EX: the load reads bank 8");
  check(c.model.abort_end(1) == 0, "past EX: group 1 restarts after the claims: " + c.model.error());
  check(c.model.bank_owner(6).kind == ak::kOwnFree && c.model.bank_owner(8).kind == ak::kOwnFree,
        "past EX: claims in flight at t0 leave their banks home, not with the new epoch");

  // a give toward a group of the same set goes home, and an issue on a bank
  // that the group did not own at t0 still faults
  Bench d;
  std::vector<uint32_t> pair;
  pair.push_back(addi(a0, zero, 9));
  pair.push_back(claim(a0));
  pair.push_back(addi(a1, zero, 2));
  li(pair, a2, desc0(0, 0, 8));
  li(pair, a3, desc1(0, 1023, 10, 0, 0));
  pair.push_back(setdesc(0, a2, a3));
  const size_t ready = pair.size();
  pair.push_back(give(a0, a1));
  pair.push_back(issue(0, 2, 0, 1));
  d.place(0, 1, 0x100, pair);
  d.place(1, 2, 0x400, {wait(zero, zero)});
  now = 100;
  d.model.set_time(now);
  for (size_t i = 0; i < ready; ++i) {
    check(d.retire_next(0) == 0, "past EX: setup of the pair: " + d.model.error());
    d.model.set_time(++now);
  }
  d.model.apb_write(grp_cmd(1), 4, 0xf);
  d.model.apb_write(grp_cmd(2), 4, 0xf);
  int causes[ak::kGroups] = {};
  causes[1] = ak::kCauseSw;
  causes[2] = ak::kCauseSw;
  check(d.model.abort_seen_set(0x6, causes) == 0, "past EX: abort of groups 1 and 2 starts: " + d.model.error());
  d.model.set_time(++now);
  check(d.retire_next(0) == 0, "past EX: give toward group 2 retires in the sequence: " + d.model.error());
  check(d.model.bank_owner(9).kind == ak::kOwnFree, "past EX: a give toward a killed group goes home");
  d.model.set_time(++now);
  check(d.retire_next(0) == 1, "past EX: an issue on a bank not owned at t0 is reported");
}

// registers.rst section 4: a halt sets the skip flag, START of a HALTED
// context keeps it, and an abort restart clears it
void test_breakpoint_skip() {
  Bench b;
  std::vector<uint32_t> code = {addi(a0, zero, 1), addi(a1, zero, 2), yield(), addi(a2, zero, 3)};
  b.place(0, 1, 0x100, code);
  b.model.apb_write(0x20100, 2, 0xf);
  check(b.model.context(0).state == ak::kHalted, "breakpoint: HALT of a READY context");
  b.model.apb_write(0x20300, 0x100, 0xf);
  b.model.apb_write(0x20304, 1, 0xf);
  b.model.apb_write(0x20100, 1, 0xf);
  check(b.retire_next(0) == 0, "breakpoint: first instruction after START of a HALTED context runs: " +
        b.model.error());
  check(b.retire_next(0) == 0, "breakpoint: second instruction runs: " + b.model.error());
  check(b.retire_next(0) == 0, "breakpoint: yield retires: " + b.model.error());
  b.model.apb_write(0x20424, 7, 0xf);
  b.place(1, 2, 0x300, {addi(a0, zero, 4), addi(a1, zero, 5)});
  const int switched = b.retire_next(1);
  check(switched == 0, "breakpoint: context 1 takes the controller: " + b.model.error());

  // RESUME sets the flag, but the abort restart clears it before the context
  // reaches the breakpoint again
  b.model.apb_write(0x20100, 2, 0xf);
  check(b.model.context(0).state == ak::kHalted, "breakpoint: HALT after the yield");
  b.model.apb_write(0x20100, 4, 0xf);
  b.model.apb_write(0x20114, 1u << ak::kEvSw, 0xf);
  b.model.apb_write(0x2043c, 4, 0xf);
  check(b.model.abort_seen(1, ak::kCauseSw) == 0 && b.model.abort_end(1) == 0, "breakpoint: abort of group 1: " +
        b.model.error());
  b.model.apb_write(0x2001c, 1, 0xf);
  check(b.retire_next(0) != 0, "breakpoint: after an abort restart the breakpoint at CTX_PC halts again");
}

// A controller store to CAP_REL takes effect for the samples from four
// cycles before its retire record (ak_cfg.rst 3.2, ak_dfe.rst 3.6), so the
// samples the model dropped since then are written after all
void test_capture_release_late() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample = [&](int value) {
    b.model.set_time(++now);
    i_value[0] = value;
    q_value[0] = 0;
    b.model.sample_cycle(1, i_value, q_value);
  };
  for (int n = 0; n < 10; ++n) sample(n);
  std::vector<uint32_t> code;
  li(code, a0, 0x20900);
  code.push_back(addi(a1, zero, 6 + 100));
  code.push_back(sw(a1, a0, 0x18));
  b.place(0, 3, 0x100, code);
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  for (int n = 0; n < 1020; ++n) sample(100 + n % 1000);
  check(ch.fill == 1024 && ch.drop == 0, "release late: ring just full");
  for (int n = 0; n < 8; ++n) sample(1500 + n);
  check(ch.fill == 1024 && ch.drop == 8 && ch.wr == 1030, "release late: eight samples dropped");

  // the store's record comes now, so the front end took it five cycles ago
  // and the last four samples find room
  for (size_t k = 0; k + 1 < code.size(); ++k) b.retire_next(0);
  b.model.set_time(++now);
  const int retired = b.retire_next(0);
  check(retired == 0, "release late: store retires: " + b.model.error());
  check(ch.base == 106 && ch.drop == 4 && ch.wr == 1034 && ch.fill == 1024 - 100 + 4,
        "release late: base " + std::to_string(ch.base) + " drop " + std::to_string(ch.drop) + " wr " +
            std::to_string(ch.wr) + " fill " + std::to_string(ch.fill));
  bool words = true;
  for (int k = 0; k < 4; ++k) words = words && b.model.bank_word(9, (1030 + k) % 1024) == (1504u + k) << 4;
  check(words, "release late: the last four samples are in the ring in order");
  check((ch.stat_flags >> 8) & 1, "release late: OVF stays set for the earlier drops");

  // an APB release applies at once
  b.model.apb_write(0x20918, 106 + 8, 0xf);
  check(ch.base == 114 && ch.fill == 1024 - 100 + 4 - 8, "release late: APB release at once");
}

// A controller store to CAP_TRIG acts at the edge that took it, five cycles
// before its record (ak_cfg.rst 3.2): the trigger sample is the one presented
// at that edge, and a search point takes its restart sample inside the window
void test_capture_trig_late() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample = [&](int value) {
    b.model.set_time(++now);
    i_value[0] = value;
    b.model.sample_cycle(1, i_value, q_value);
  };
  std::vector<uint32_t> code;
  li(code, a0, 0x20900);
  code.push_back(addi(a1, zero, 1));
  code.push_back(sw(a1, a0, 0x14));
  li(code, a2, 0x002f0002);
  code.push_back(sw(a2, a0, 0x14));
  b.place(0, 3, 0x100, code);
  const ak::Channel &ch = b.model.channel(0);
  for (int n = 0; n < 30; ++n) sample(n);
  check(ch.state == ak::kChanArmed && ch.wr == 30, "trig late: 30 samples overwritten");

  // software trigger taken at the edge of sample 25
  for (int k = 0; k < 3; ++k) b.retire_next(0);
  b.model.set_time(now + 1);
  const int retired = b.retire_next(0);
  check(retired == 0, "trig late: store retires: " + b.model.error());
  check(ch.trig == 25 && ch.base == 21 && ch.fill == 9 && ch.wr == 30,
        "trig late: trig " + std::to_string(ch.trig) + " base " + std::to_string(ch.base) + " fill " +
            std::to_string(ch.fill) + " wr " + std::to_string(ch.wr));
  check(ch.state == ak::kChanTriggered && (b.model.context(0).pending >> ak::kEvDetect0 & 1),
        "trig late: DETECT0 posted");
  bool words = true;
  for (int k = 21; k < 30; ++k) words = words && b.model.bank_word(9, k) == static_cast<uint32_t>(k) << 4;
  check(words, "trig late: ring words kept through the replay");

  // search point at 47, taken where WR is 45: the restart sample is the
  // third of the window
  now += 1;
  for (int n = 30; n < 50; ++n) sample(n);
  for (size_t k = 0; k < 2; ++k) b.retire_next(0);
  b.model.set_time(now + 1);
  check(b.retire_next(0) == 0, "trig late: search point retires: " + b.model.error());
  check(!ch.search_from && ch.search_index == 47, "trig late: restart sample taken inside the window");
}

// A reset starts the time base again, so the capture log and the owners
// shown before it must not reach the run after it
void test_capture_after_reset() {
  Bench b;
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 5000;
  auto sample = [&](int value) {
    b.model.set_time(++now);
    i_value[0] = value;
    b.model.sample_cycle(1, i_value, q_value);
  };
  auto setup = [&] {
    b.model.apb_write(0x20904, 0x0301, 0xf);
    b.model.apb_write(0x20908, 0x9, 0xf);
    b.model.apb_write(0x2090c, 4, 0xf);
    b.model.apb_write(0x20900, 1, 0xf);
  };

  // earlier run, ring bound and shown as owned by channel 0
  setup();
  b.model.owner_seen(9, 0x40, now);
  now += 1;
  for (int n = 0; n < 40; ++n) sample(1000 + n);
  b.model.apb_write(0x20914, 1, 0xf);
  for (int n = 0; n < 40; ++n) sample(2000 + n);

  // reset, then the store of test_capture_trig_late at earlier times
  b.model.reset();
  now = 1000;
  b.model.set_time(now);
  b.model.owner_seen(9, 0x00, now);
  setup();
  b.model.owner_seen(9, 0x40, now);
  std::vector<uint32_t> code;
  li(code, a0, 0x20900);
  code.push_back(addi(a1, zero, 1));
  code.push_back(sw(a1, a0, 0x14));
  b.place(0, 3, 0x100, code);
  const ak::Channel &ch = b.model.channel(0);
  now += 1;
  for (int n = 0; n < 30; ++n) sample(n);
  check(ch.state == ak::kChanArmed && ch.wr == 30, "after reset: 30 samples overwritten, wr " + std::to_string(ch.wr));
  for (int k = 0; k < 3; ++k) b.retire_next(0);
  b.model.set_time(now + 1);
  check(b.retire_next(0) == 0, "after reset: store retires: " + b.model.error());
  check(ch.trig == 25 && ch.base == 21 && ch.fill == 9 && ch.wr == 30,
        "after reset: trig " + std::to_string(ch.trig) + " base " + std::to_string(ch.base) + " fill " +
            std::to_string(ch.fill) + " wr " + std::to_string(ch.wr));
}

// A controller store to CAP_WMARK holds the new level from four cycles
// before its record, so a sample that lands in between can post WMARK for a
// wait right behind the store
void test_wmark_late() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x20910, 50, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample_at = [&](uint32_t time) {
    b.model.set_time(now = time);
    b.model.sample_cycle(1, i_value, q_value);
  };
  std::vector<uint32_t> code;
  li(code, a0, 0x20900);
  code.push_back(addi(a1, zero, 1 << ak::kEvWmark0));
  code.push_back(wait(a2, a1));
  code.push_back(addi(a3, zero, 62));
  code.push_back(sw(a3, a0, 0x10));
  code.push_back(wait(a2, a1));
  b.place(0, 3, 0x100, code);
  b.model.set_time(now);
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  for (int n = 0; n < 61; ++n) sample_at(now + 1);
  check(ch.state == ak::kChanTriggered && ch.fill == 61, "wmark late: 61 samples held");
  for (int k = 0; k < 4; ++k) check(b.retire_next(0) == 0, "wmark late: first wait takes WMARK0: " + b.model.error());
  check(!(b.model.context(0).pending >> ak::kEvWmark0 & 1), "wmark late: WMARK0 taken");
  check(b.retire_next(0) == 0, "wmark late: level set up");

  // sample 62 presented five cycles before the store's record
  const uint32_t record = now + 20;
  sample_at(record - 5);
  b.model.set_time(record);
  check(b.retire_next(0) == 0, "wmark late: store retires: " + b.model.error());
  check(b.model.context(0).pending >> ak::kEvWmark0 & 1, "wmark late: WMARK0 posted under the new level");
  b.model.set_time(record + 1);
  check(b.retire_next(0) == 0, "wmark late: wait right behind the store retires: " + b.model.error());

  // with no sample in between, the flag was clear under the old level and
  // FILL already above the new one, so nothing is posted
  Bench quiet;
  quiet.model.apb_write(0x20904, 0x0301, 0xf);
  quiet.model.apb_write(0x20908, 0x9, 0xf);
  quiet.model.apb_write(0x20910, 50, 0xf);
  quiet.model.apb_write(0x20900, 1, 0xf);
  quiet.place(0, 3, 0x100, code);
  quiet.model.set_time(now = 1000);
  quiet.model.apb_write(0x20914, 1, 0xf);
  for (int n = 0; n < 62; ++n) {
    quiet.model.set_time(++now);
    quiet.model.sample_cycle(1, i_value, q_value);
  }
  for (int k = 0; k < 5; ++k) quiet.retire_next(0);
  quiet.model.set_time(now + 20);
  check(quiet.retire_next(0) == 0, "wmark late: quiet store retires: " + quiet.model.error());
  check(!(quiet.model.context(0).pending >> ak::kEvWmark0 & 1), "wmark late: no WMARK0 without a rise to the level");
}

// A Viterbi save stopped by a kill leaves its state area as it was, without
// its marker, or complete (ak_vit.rst section 6). The next job that restores
// the area is accepted with the completion of any of the three.
void test_vit_killed_save() {
  constexpr int kIn = 1, kOut = 2, kState = 700;
  constexpr uint32_t kRate = 0x5b | 0x79 << 8;
  auto vit_job = [](bool first, int in_base, int steps, int out_base) {
    ak::Job job;
    job.unit = 3;
    job.op = 1;
    job.desc_mask = 3;
    job.desc[0][0] = desc0(in_base, 0, steps / 2);
    job.desc[0][1] = desc1(0, 1023, kIn, 0, 0);
    job.desc[1][0] = desc0(out_base, 0, 40);
    job.desc[1][1] = desc1(0, 1023, kOut, 0, 1);
    job.param[0] = kRate | (first ? 1u << 16 : 1u << 18);
    job.param[1] = static_cast<uint32_t>(steps) | kState << 16;
    job.param[2] = 0x1 | 0x1 << 8;
    return job;
  };
  auto issue_code = [](const ak::Job &job, std::vector<uint32_t> &code) {
    for (int d = 0; d < 2; ++d) {
      li(code, a0, job.desc[d][0]);
      li(code, a1, job.desc[d][1]);
      code.push_back(setdesc(d, a0, a1));
    }
    for (int n = 0; n < 3; ++n) {
      li(code, a0, job.param[n]);
      code.push_back(setparam(n, a0));
    }
    code.push_back(issue(3, 1, 0, 3));
  };
  auto claims = [](std::vector<uint32_t> &code) {
    for (int bank : {kIn, kOut}) {
      code.push_back(addi(a0, zero, bank));
      code.push_back(claim(a0));
    }
  };

  // soft inputs of alternating sign, so the decoder has work to do
  Bench b;
  for (int w = 0; w < 200; ++w) b.model.write_word(0x81000 + 4 * w, w % 3 ? 0x0b0bf5f5u : 0xf50b0bf5u);
  const ak::Job first = vit_job(true, 0, 100, 0);
  const ak::Job second = vit_job(false, 50, 200, 1);

  // context 0 (group 1): first job, then the continue job, killed by its own abort
  std::vector<uint32_t> code;
  claims(code);
  issue_code(first, code);
  code.push_back(addi(a3, zero, 1 << 3));
  code.push_back(vwait(a3));
  issue_code(second, code);
  code.push_back(addi(s1, zero, 1));
  code.push_back(abort_insn(s1));
  b.place(0, 1, 0x100, code);
  check(b.run(0).kind == ak::Step::kRetry, "killed save: first job waited for");
  ak::Model spare = b.model;
  const ak::JobResult first_result = spare.run_job(first);
  check(first_result.status == ak::kCplDone, "killed save: first job decodes");
  check(b.model.complete(3, 0, 0, first_result.status, first_result.result[0], first_result.result[1]) == 0,
        "killed save: first job completes: " + b.model.error());
  b.run(0);

  // completions of the three areas, from the model before the kill
  ak::Model untouched = b.model;
  const ak::JobResult as_before = untouched.run_job(second);
  const ak::JobResult complete = untouched.run_job(second);
  check(as_before.status == ak::kCplDone && complete.status == ak::kCplDone &&
            as_before.result[1] != complete.result[1],
        "killed save: the untouched and the complete area give different results");

  check(b.model.abort_seen(1, ak::kCauseSw) == 0 && b.model.abort_end(1) == 0,
        "killed save: abort of group 1: " + b.model.error());
  check(!b.model.word_known(0x82000 + 4 * kState) &&
            !b.model.word_known(0x82000 + 4 * (kState + ak::kVitStateWords - 1)),
        "killed save: the state area is unknown after the kill");
  check(b.model.word_known(0x82000 + 4 * (kState - 1)), "killed save: a word outside the job stays known");

  // context 1 (group 2) takes the banks and issues the continue job again
  std::vector<uint32_t> again;
  claims(again);
  issue_code(second, again);
  again.push_back(addi(a3, zero, 1 << 3));
  again.push_back(vwait(a3));
  auto restored = [&](int status, uint32_t r0, uint32_t r1) {
    Bench trial;
    trial.model = b.model;
    trial.place(1, 2, 0x400, again);
    trial.run(1);
    const int verdict = trial.model.complete(3, 1, 0, status, r0, r1);
    return std::make_pair(verdict, trial.model);
  };

  auto refused = restored(ak::kCplRefused, 0, 0);
  check(refused.first == 0, "killed save: a refusal (no marker) is accepted: " + refused.second.error());
  check(refused.second.bank_word(kOut, kState) >> 16 == 0, "killed save: the model's area has no marker after it");
  check(!refused.second.word_known(0x82000 + 4 * (kState + 30)), "killed save: an area without marker stays unknown");

  auto before = restored(as_before.status, as_before.result[0], as_before.result[1]);
  check(before.first == 0, "killed save: the untouched area is accepted: " + before.second.error());
  check(before.second.word_known(0x82000 + 4 * (kState + 30)), "killed save: the untouched area is known again");

  auto whole = restored(complete.status, complete.result[0], complete.result[1]);
  check(whole.first == 0, "killed save: the complete area is accepted: " + whole.second.error());

  auto wrong = restored(ak::kCplDone, as_before.result[0] ^ 1, as_before.result[1]);
  check(wrong.first == 1, "killed save: a completion of none of the three areas is reported");
}

// A controller release that returns the ring is taken by the channel with
// the sample presented one edge before its retire record, so a sample at
// the record's own edge is handled under the held trigger it applies
void test_ring_back_late() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample = [&](int value) {
    b.model.set_time(now += 9);
    i_value[0] = value;
    b.model.sample_cycle(1, i_value, q_value);
  };
  for (int n = 0; n < 10; ++n) sample(n);
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  check(ch.state == ak::kChanTriggered, "ring back late: triggered");
  for (int n = 0; n < 3; ++n) sample(20 + n);
  b.model.apb_write(0x20914, 1, 0xf);
  check(ch.held, "ring back late: second trigger held");
  for (int n = 0; n < 600; ++n) sample(100 + n);
  b.model.apb_write(0x20918, (ch.base + 600) & 0xffff, 0xf);
  for (int n = 0; n < 700; ++n) sample(800 + n % 100);
  check(ch.age == 1024 && ch.fill < 1024, "ring back late: AGE held at 1,024 with room left");

  std::vector<uint32_t> code;
  code.push_back(addi(a0, zero, 9));
  code.push_back(release(a0));
  b.place(0, 3, 0x100, code);
  b.retire_next(0);
  const uint32_t wr_before = ch.wr;
  const uint32_t drop_before = ch.drop;
  sample(7777);
  const int retired = b.retire_next(0);
  check(retired == 0, "ring back late: release retires: " + b.model.error());
  check(ch.trig == ((wr_before - 1024) & 0xffff),
        "ring back late: TRIG " + std::to_string(ch.trig) + ", expected " + std::to_string((wr_before - 1024) & 0xffff));
  check(ch.wr == wr_before && ch.drop == drop_before + 1 && ch.fill == 1024,
        "ring back late: the sample of the record's edge is dropped under K = 1,024");
  check(ch.state == ak::kChanTriggered && (b.model.context(0).pending >> ak::kEvDetect0 & 1),
        "ring back late: held trigger applied and DETECT posted");
}

// A release that returns the ring with a trigger held, recorded in the
// first cycle of its group's abort: the ring goes to ARMED with the trigger
// still held, and the trigger is applied after the abort
void test_ring_back_held_abort() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample = [&](int value) {
    b.model.set_time(++now);
    i_value[0] = value;
    b.model.sample_cycle(1, i_value, q_value);
  };
  for (int n = 0; n < 10; ++n) sample(n);
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  for (int n = 0; n < 3; ++n) sample(20 + n);
  b.model.apb_write(0x20914, 1, 0xf);
  check(ch.state == ak::kChanTriggered && ch.held, "ring back held abort: triggered with a trigger held");
  for (int n = 0; n < 5; ++n) sample(30 + n);

  std::vector<uint32_t> code;
  code.push_back(addi(a0, zero, 9));
  code.push_back(release(a0));
  b.place(0, 3, 0x100, code);
  b.retire_next(0);
  const uint32_t wr_before = ch.wr;
  sample(40);
  check(b.retire_next(0) == 0, "ring back held abort: release retires: " + b.model.error());
  check(ch.state != ak::kChanArmed && !ch.held, "ring back held abort: the late return applies the trigger");
  b.model.apb_write(0x2047c, 4, 0xf);
  check(b.model.abort_seen(3, ak::kCauseSw) == 0, "ring back held abort: abort starts: " + b.model.error());
  check(ch.state == ak::kChanArmed && ch.held && !ch.abort_wait && ch.wr == wr_before + 1,
        "ring back held abort: ARMED with the trigger held, state " + std::to_string(ch.state) + " wr " +
            std::to_string(ch.wr));
  check(b.model.bank_owner(9) == (ak::Owner{ak::kOwnChan, 0}), "ring back held abort: ring with its channel");
  sample(41);
  check(ch.state == ak::kChanArmed && ch.held, "ring back held abort: trigger held during the sequence");
  check(b.model.abort_end(3) == 0, "ring back held abort: abort ends: " + b.model.error());
  check(ch.state != ak::kChanArmed && !ch.held, "ring back held abort: trigger applied after the abort");
}

// A search point drops a held trigger from before its index, keeps one from
// after it, and shows FROM until the restart sample is taken
void test_search_point() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 4, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 1000;
  auto sample = [&]() {
    b.model.set_time(now += 9);
    b.model.sample_cycle(1, i_value, q_value);
  };
  auto stat = [&]() {
    uint32_t value = 0;
    b.model.apb_read(0x2092c, value);
    return value;
  };
  for (int n = 0; n < 10; ++n) sample();
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  for (int n = 0; n < 5; ++n) sample();
  b.model.apb_write(0x20914, 1, 0xf);
  check(ch.held, "search point: trigger held at WR 15");
  for (int n = 0; n < 5; ++n) sample();

  // index 30 is after the held trigger sample (15): dropped, FROM set
  b.model.apb_write(0x20914, 2u | 30u << 16, 0xf);
  check(!ch.held && (stat() >> 6 & 1), "search point: held trigger before the index dropped, FROM set");
  for (int n = 0; n < 9; ++n) sample();
  sample();
  check(ch.wr == 30 && (stat() >> 6 & 1), "search point: FROM until the sample at the index");
  sample();
  check(ch.wr == 31 && !(stat() >> 6 & 1), "search point: FROM clears with the restart sample");

  // a held trigger from after the index stays
  b.model.apb_write(0x20914, 1, 0xf);
  check(ch.held, "search point: trigger held at WR 31");
  b.model.apb_write(0x20914, 3u | 20u << 16, 0xf);
  check(ch.held && (stat() >> 6 & 1), "search point: a held trigger after the index is kept with the write's own trigger");
  b.model.apb_write(0x20900, 0, 0xf);
  check(!(stat() >> 6 & 1), "search point: disable clears it");
}

// A HALT that finds the context running stays pending; a RESUME long after
// the context's last record finds it halted, because the halt took it after
// that instruction at the latest
void test_halt_settle() {
  Bench b;
  b.place(0, 1, 0x100, {addi(a0, zero, 1), addi(a1, zero, 2), addi(a2, zero, 3)});
  b.model.set_time(500);
  check(b.retire_next(0) == 0, "halt settle: first record: " + b.model.error());
  b.model.set_time(502);
  b.model.apb_write(0x20100, 2, 0xf);
  check(b.model.context(0).state == ak::kRunning, "halt settle: HALT of a running context is pending");
  b.model.set_time(550);
  b.model.apb_write(0x20100, 4, 0xf);
  check(b.model.context(0).state == ak::kReady, "halt settle: RESUME 50 cycles later finds it halted");
  b.model.set_time(560);
  const int resumed = b.retire_next(0);
  check(resumed == 0, "halt settle: the resumed context retires: " + b.model.error());

  // RESUME 30 cycles after the last record: the halt has taken the context,
  // which is READY again; RESUME 5 cycles after: the context runs on, and a
  // leave in between is taken as the halt
  b.place(1, 2, 0x300, {addi(a0, zero, 4), addi(a1, zero, 5), addi(a2, zero, 6)});
  b.model.set_time(600);
  b.model.apb_write(0x20100, 2, 0xf);
  b.model.set_time(590 + 40);
  b.model.apb_write(0x20100, 4, 0xf);
  check(b.model.context(0).state == ak::kReady, "halt settle: RESUME 30 cycles later makes it READY");
  b.model.set_time(640);
  const int other = b.retire_next(1);
  check(other == 0, "halt settle: another context runs: " + b.model.error());
  b.model.set_time(650);
  b.model.apb_write(0x20140, 2, 0xf);
  b.model.set_time(655);
  b.model.apb_write(0x20140, 4, 0xf);
  check(b.model.context(1).state == ak::kRunning, "halt settle: RESUME 15 cycles later keeps it running");
  b.model.set_time(660);
  const int switched = b.retire_next(0);
  check(switched == 0, "halt settle: the leave of context 1 is taken as its halt: " + b.model.error());
  b.model.set_time(670);
  const int back = b.retire_next(1);
  b.model.set_time(690);
  const int again = b.retire_next(1);
  check(back == 0 && again == 0, "halt settle: context 1 runs again after the RESUME: " + b.model.error());

  // RESUME withdrew the halt, so a leave long after it needs a reason
  Bench w;
  w.place(0, 1, 0x100, {addi(a0, zero, 1), addi(a1, zero, 2), addi(a2, zero, 3)});
  w.place(1, 2, 0x300, {addi(a0, zero, 4), addi(a1, zero, 5), addi(a2, zero, 6)});
  w.model.set_time(700);
  check(w.retire_next(0) == 0, "resume: first record");
  w.model.set_time(702);
  w.model.apb_write(0x20100, 2, 0xf);
  w.model.set_time(706);
  w.model.apb_write(0x20100, 4, 0xf);
  uint32_t irq = 0;
  w.model.apb_read(0x20010, irq);
  check(w.model.context(0).state == ak::kRunning && !(irq & ak::kIrqDebug),
        "resume: RESUME withdraws the pending halt, no DEBUG");
  w.model.set_time(740);
  w.retire_next(1);
  w.model.set_time(760);
  const int late = w.retire_next(1);
  check(late != 0, "resume: a leave 30 cycles after RESUME without a reason is reported");
}

// HALT with STEP seen while the model still has the context running may
// have met the context after its leave in the design, which then steps it
// once; HALT with STEP of a READY context may have met one that the design
// had just started, which drops the STEP
void test_step_at_leave() {
  Bench b;
  b.place(0, 1, 0x100, {addi(a0, zero, 1), yield(), addi(a1, zero, 2), addi(a2, zero, 3)});
  b.place(1, 2, 0x300, {addi(a0, zero, 4), yield(), addi(a1, zero, 5), addi(a2, zero, 6), addi(a3, zero, 7)});
  b.model.set_time(800);
  check(b.retire_next(0) == 0, "step at leave: first record: " + b.model.error());
  b.model.set_time(802);
  b.model.apb_write(0x20100, 0xa, 0xf);
  b.model.set_time(803);
  check(b.retire_next(0) == 0, "step at leave: yield record after the write: " + b.model.error());
  b.model.set_time(806);
  check(b.retire_next(1) == 0, "step at leave: other context: " + b.model.error());
  check(b.model.context(0).state == ak::kHalted, "step at leave: the pending halt takes the yielding context");
  b.model.set_time(820);
  check(b.retire_next(1) == 0, "step at leave: other context yields: " + b.model.error());
  b.model.set_time(830);
  check(b.retire_next(0) == 0, "step at leave: the step after the leave: " + b.model.error());
  check(b.model.context(0).state == ak::kHalted, "step at leave: halted again after one record");
  b.model.set_time(840);
  b.retire_next(1);
  b.model.set_time(850);
  b.retire_next(0);
  b.model.set_time(860);
  check(b.retire_next(1) != 0, "step at leave: a second record after the step is reported");

  // The STEP dropped by a context started in the cycle of the write
  Bench r;
  r.place(0, 1, 0x100, {yield(), addi(a0, zero, 1), addi(a1, zero, 2), addi(a2, zero, 3)});
  r.place(1, 2, 0x300, {yield(), addi(a0, zero, 4), addi(a1, zero, 5)});
  r.model.set_time(900);
  r.retire_next(0);
  r.model.set_time(903);
  r.retire_next(1);
  r.model.set_time(910);
  r.model.apb_write(0x20100, 0xa, 0xf);
  r.model.set_time(1000);
  r.model.apb_write(0x20100, 0x4, 0xf);
  r.model.set_time(1010);
  const int first = r.retire_next(0);
  r.model.set_time(1011);
  const int second = r.retire_next(0);
  r.model.set_time(1020);
  const int third = r.retire_next(0);
  check(first == 0 && second == 0 && third == 0,
        "step at leave: a context resumed after a dropped STEP runs on: " + r.model.error());
}

// The load right after a done reads the slack that the done recorded. APB
// reads settle a few cycles later, and a deadline from GRP_CMD ARM leaves the
// slack to the record.
void test_slack_next_load() {
  Bench b;
  std::vector<uint32_t> code;
  li(code, a0, 5000);
  code.push_back(rearm(a0));
  for (int n = 0; n < 20; ++n) code.push_back(addi(s0, s0, 1));
  code.push_back(done());
  code.push_back(lui(a1, 0x20000));
  code.push_back(lw(a2, a1, 0x458));       // group 2 GRP_MIN_SLACK
  b.place(0, 2, 0x100, code);
  uint32_t now = 100;
  for (size_t n = 0; n + 2 < code.size(); ++n) {
    b.model.set_time(now++);
    check(b.retire_next(0) == 0, "slack: program runs: " + b.model.error());
  }
  const int32_t recorded = 5000 - (static_cast<int32_t>(now - 1) - 102);  // rearm at 102
  check(b.model.group(2).min_slack == recorded, "slack: done records deadline less its time");
  b.model.set_time(now++);
  check(b.retire_next(0) == 0, "slack: lui retires");
  b.model.set_time(now);
  ak::Model copy = b.model;
  ak::Step step = copy.execute(0, true, nullptr);
  check(!step.volatile_rd && step.rec.rd_value == static_cast<uint32_t>(recorded),
        "slack: the next load takes the recorded slack");
  check(b.retire_next(0, [](ak::Retire &r) { r.rd_value = 0x7fffffff; }) == 1,
        "slack: a load that returns the reset value is reported");
  uint32_t data = 0;
  check(b.model.apb_read(0x20458, data) == 2, "slack: APB read in the cycles after the done is open");
  b.model.set_time(now + ak::kSlackLag + 1);
  check(b.model.apb_read(0x20458, data) == 0 && data == static_cast<uint32_t>(recorded),
        "slack: APB read after the lag shows the slack");

  Bench c;
  c.model.apb_write(0x20460, 3000, 0xf);     // group 3 GRP_DEADLINE
  c.model.set_time(10);
  c.model.apb_write(0x2047c, 1, 0xf);        // GRP_CMD ARM
  c.place(0, 3, 0x100, {done(), lui(a1, 0x20000), lw(a2, a1, 0x478)});
  c.model.set_time(50);
  c.retire_next(0);
  c.model.set_time(51);
  c.retire_next(0);
  c.model.set_time(52);
  ak::Step armed = c.model.execute(0, true, nullptr);
  check(armed.volatile_rd, "slack: slack of a GRP_CMD ARM deadline is taken from the record");
}

// Disabling a channel keeps DROP and the sticky flags until the next enable
// or a write of 1, while WR, BASE, FILL and TRIG read zero
void test_capture_disable() {
  Bench b;
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x2090c, 0, 0xf);
  b.model.apb_write(0x20900, 1, 0xf);
  b.model.apb_write(0x20914, 1, 0xf);
  const ak::Channel &ch = b.model.channel(0);
  check(ch.state == ak::kChanTriggered, "disable: software trigger with an empty ring");
  int i_value[5] = {};
  int q_value[5] = {};
  uint32_t now = 10;
  for (int n = 0; n < 1024 + 33; ++n) {
    b.model.set_time(now++);
    b.model.sample_cycle(1, i_value, q_value);
  }
  uint32_t data = 0;
  b.model.apb_read(0x20928, data);
  check(data == 33, "disable: 33 samples dropped");
  b.model.apb_read(0x2092c, data);
  check(data == 0x104, "disable: CAP_STAT TRIGGERED with OVF");

  b.model.set_time(now += 20);
  b.model.apb_write(0x20900, 0, 0xf);
  b.model.set_time(now + 1);
  check(b.model.apb_read(0x20928, data) == 2, "disable: DROP open while samples in flight settle");
  b.model.set_time(now += ak::kDisableSettle + 1);
  check(b.model.apb_read(0x20928, data) == 0 && data == 33, "disable: DROP kept");
  check(b.model.apb_read(0x2092c, data) == 0 && data == 0x100, "disable: OVF kept, state DISABLED");
  const uint32_t zeros[] = {0x2091c, 0x20920, 0x20924, 0x20918};
  for (uint32_t addr : zeros) {
    check(b.model.apb_read(addr, data) == 0 && data == 0, "disable: WR, TRIG, FILL and BASE read zero");
  }

  b.model.apb_write(0x2092c, 0x100, 0xf);
  check(b.model.apb_read(0x2092c, data) == 0 && data == 0, "disable: write of 1 clears OVF");

  // a trigger held when the channel is disabled reads zero in HELD
  Bench h;
  h.model.apb_write(0x20904, 0x0301, 0xf);
  h.model.apb_write(0x20908, 0x9, 0xf);
  h.model.apb_write(0x20900, 1, 0xf);
  int zero_i[5] = {};
  int zero_q[5] = {};
  for (uint32_t t = 10; t <= 20; t += 10) {
    h.model.set_time(t);
    h.model.apb_write(0x20914, 1, 0xf);
    for (int n = 0; n < 5; ++n) h.model.sample_cycle(1, zero_i, zero_q);
  }
  h.model.apb_read(0x2092c, data);
  check((data & 0x10) != 0, "disable: second trigger held in TRIGGERED");
  h.model.set_time(100);
  h.model.apb_write(0x20900, 0, 0xf);
  h.model.set_time(100 + ak::kDisableSettle + 1);
  check(h.model.apb_read(0x2092c, data) == 0 && data == 0, "disable: HELD reads zero while disabled");
  check(b.model.apb_read(0x20928, data) == 0 && data == 33, "disable: DROP kept over the OVF clear");
  b.model.set_time(now + 1);
  b.model.apb_write(0x20900, 1, 0xf);
  b.model.apb_read(0x20928, data);
  check(data == 0 && (ch.stat_flags & 0x700) == 0, "disable: enable resets DROP and the flags");
}

// AGC levels keep bits 28:0, and a power between the written and the kept
// level steps the gain down
void test_agc_level() {
  Bench b;
  uint32_t data = 0;
  for (int c = 0; c < 2; ++c) {
    b.model.apb_write(0x209a4 + 0x10 * c, 0x20001234, 0xf);
    b.model.apb_write(0x209a8 + 0x10 * c, 0x20001234, 0xf);
    b.model.apb_read(0x209a4 + 0x10 * c, data);
    check(data == 0x1234, "agc: AGC_HI keeps 28:0");
    b.model.apb_read(0x209a8 + 0x10 * c, data);
    check(data == 0x1234, "agc: AGC_LO keeps 28:0");
  }
  b.model.apb_write(0x20980, 0x20, 0xf);     // GAIN word 0
  b.model.apb_write(0x20904, 0x0301, 0xf);
  b.model.apb_write(0x20908, 0x9, 0xf);
  b.model.apb_write(0x20930, 0x00010100, 0xf);  // port 0, delay 1, window 1
  b.model.apb_write(0x209a0, 0x0111, 0xf);   // EN, MAP word 0, STEP 1, SETTLE 0
  b.model.apb_write(0x20900, 1, 0xf);
  int i_value[5] = {100};
  int q_value[5] = {100};
  for (int n = 0; n < 4; ++n) {
    b.model.set_time(10 + n);
    b.model.sample_cycle(1, i_value, q_value);
  }
  b.model.set_time(13 + ak::kAgcLag);
  b.model.apb_read(0x20980, data);
  check((data & 0x3f) < 0x20, "agc: P of 20,000 steps the gain down");
}

// Word 1 is mapped by both AGCs. Channel 1 steps it alone when channel 0
// makes no change, channel 0 takes it when both step at one edge, and a
// GAIN write taken at the edge of a step loses the stepping AGC's words.
void test_agc_shared_word() {
  Bench b;
  b.model.apb_write(0x20980, 0x00202020, 0xf);
  for (int c = 0; c < 2; ++c) {
    const uint32_t block = 0x20900 + 0x40 * c;
    b.model.apb_write(block + 0x04, 0x0300 | 1u << c, 0xf);
    b.model.apb_write(block + 0x08, static_cast<uint32_t>(c) << (4 * c), 0xf);
    b.model.apb_write(block + 0x30, 0x00010100 | static_cast<uint32_t>(c), 0xf);  // delay 1, window 1
    b.model.apb_write(0x209a4 + 0x10 * c, 1000, 0xf);
    b.model.apb_write(0x209a8 + 0x10 * c, 100, 0xf);
  }
  b.model.apb_write(0x209a0, 0x0131, 0xf);   // words 0 and 1, STEP 1, SETTLE 0
  b.model.apb_write(0x209b0, 0x0261, 0xf);   // words 1 and 2, STEP 2, SETTLE 0
  b.model.apb_write(0x20900, 1, 0xf);
  b.model.apb_write(0x20940, 1, 0xf);

  // P of each sample is that of the sample before: 0 first, then 200 for M
  // and 1,800 for H
  const int mid = 10;
  const int high = 30;
  const int level[2][6] = {{mid, mid, mid, high, mid, mid}, {mid, high, mid, high, mid, mid}};
  for (int n = 0; n < 6; ++n) {
    int i_value[5] = {level[0][n], level[1][n]};
    int q_value[5] = {level[0][n], level[1][n]};
    b.model.set_time(10 + static_cast<uint32_t>(n));
    b.model.sample_cycle(3, i_value, q_value);
  }
  b.model.set_time(30);
  check(b.model.gain_at(19) == 0x00202020, "agc shared: words before the first step");
  check(b.model.gain_at(20) == 0x00222121, "agc shared: both step up, channel 0 takes word 1");
  check(b.model.gain_at(21) == 0x00222121, "agc shared: no step at edge 21");
  check(b.model.gain_at(22) == 0x00201f21, "agc shared: channel 1 alone steps word 1 down");
  check(b.model.gain_at(24) == 0x001e1e20, "agc shared: both step down, channel 0 takes word 1");

  // channel 1 steps at edge 41, and a GAIN write is taken there
  for (int n = 0; n < 2; ++n) {
    int i_value[5] = {mid, n == 0 ? high : mid};
    int q_value[5] = {mid, n == 0 ? high : mid};
    b.model.set_time(30 + static_cast<uint32_t>(n));
    b.model.sample_cycle(3, i_value, q_value);
  }
  b.model.set_time(41 + ak::kApbTaken);
  b.model.apb_write(0x20980, 0x10101010, 0xf);
  check(b.model.gain_at(40) == 0x001e1e20, "agc shared: words before the write");
  check(b.model.gain_at(41) == 0x101c1c10, "agc shared: write loses the words of channel 1");

  // a write taken at the edge before a step is the step's starting point
  for (int n = 0; n < 2; ++n) {
    int i_value[5] = {n == 0 ? high : mid, mid};
    int q_value[5] = {n == 0 ? high : mid, mid};
    b.model.set_time(50 + static_cast<uint32_t>(n));
    b.model.sample_cycle(3, i_value, q_value);
  }
  b.model.set_time(60 + ak::kApbTaken);
  b.model.apb_write(0x20980, 0x00080808, 0xf);
  check(b.model.gain_at(60) == 0x00080808, "agc shared: write taken before channel 0 steps");
  check(b.model.gain_at(61) == 0x00080707, "agc shared: channel 0 steps from the written words");
  uint32_t data = 0;
  b.model.apb_read(0x20980, data);
  check(data == 0x00080707, "agc shared: GAIN");
}

int main(int argc, char **argv) {
  // a named test runs alone
  if (argc > 1) {
    const std::map<std::string, void (*)()> named = {
        {"slack_next_load", test_slack_next_load},
        {"capture_disable", test_capture_disable},
        {"agc_level", test_agc_level},
        {"abort_past_ex", test_abort_past_ex},
        {"agc_shared_word", test_agc_shared_word},
        {"capture_after_reset", test_capture_after_reset},
        {"ring_back_held_abort", test_ring_back_held_abort},
    };
    for (int n = 1; n < argc; ++n) {
      const auto found = named.find(argv[n]);
      if (found == named.end()) {
        std::printf("ak_model_test: no test %s\n", argv[n]);
        return 1;
      }
      found->second();
    }
    std::printf("ak_model_test: %d failure(s)\n", failures);
    return failures ? 1 : 0;
  }

  test_loops();
  test_ownership();
  test_job();
  test_retire_checks();
  test_wait_events();
  test_timers();
  test_abort();
  test_fault_abort();
  test_abort_set();
  test_two_units();
  test_dma();
  test_capture();
  test_held_trigger();
  test_agen();
  test_timing();
  test_abort_squash();
  test_abort_past_ex();
  test_breakpoint_skip();
  test_capture_release_late();
  test_capture_trig_late();
  test_capture_after_reset();
  test_halt_settle();
  test_wmark_late();
  test_vit_killed_save();
  test_ring_back_late();
  test_ring_back_held_abort();
  test_search_point();
  test_step_at_leave();
  test_slack_next_load();
  test_capture_disable();
  test_agc_level();
  test_agc_shared_word();
  std::printf("ak_model_test: %d failure(s)\n", failures);
  return failures ? 1 : 0;
}
