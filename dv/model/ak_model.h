// =============================================================================
// ak_model.h : Angklung-BBP transaction-level reference model
// =============================================================================

#ifndef AK_MODEL_H
#define AK_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace ak {

// =============================================================================
// Sizes and address map
// =============================================================================

constexpr int kContexts  = 8;
constexpr int kGroups    = 32;
constexpr int kBanks     = 16;
constexpr int kBankWords = 1024;
constexpr int kUnits     = 6;
constexpr int kSlots     = 4;
constexpr int kDescs     = 4;
constexpr int kParams    = 4;
constexpr int kChannels  = 2;
// Cycles after a completion in which a vres may still show the old record
constexpr uint32_t kSlotWindow = 8;

// Cycles a context must have been READY, and its rank unchanged, before a
// yield that keeps another context is reported. The scheduler's registered
// choices and the RETRY event (every 16 cycles) lag the model by that much.
constexpr uint32_t kPickSlack = 40;

// Cycles after its last record before a running context's fault or ebreak is
// taken as done when its registers are read
constexpr uint32_t kFaultSettle = 16;

// Cycles after its last record before a running context with a halt pending
// is taken as halted when its registers are read or written; longer than a
// divide wait and a scalar bank access
constexpr uint32_t kHaltSettle = 40;

// The scheduler takes a CTX_CTRL write a few cycles before its APB transfer
// ends, so a leave or a record that such a write explains is held this long
// before it is reported
constexpr uint32_t kCtrlLag = 6;

// A HALT that the model applies at once to a READY or WAITING context may
// meet a context the design has already picked; its records of this many
// cycles after the HALT are taken as a running context's, with the halt
// pending
constexpr uint32_t kHaltPicked = 12;

// RESUME withdraws a pending halt, and a halt leave in the cycle in which the
// scheduler takes it counts as a yield. The model sees RESUME at the end of
// its transfer, so a leave that it finds this many cycles after RESUME is
// still taken as that yield, and a later one needs a reason of its own.
constexpr uint32_t kResumeLeave = 8;

// A context that faults at an ownership check within this many cycles of its
// last retire around the first cycle of another group's abort may have seen
// that group as the final owner (interface section 8)
constexpr int32_t kKilledViewSlack = 4;

// GRP_ABORTS counts at the restart step, which can fall between the cycle in
// which the scheduler answers a read and the end of its APB transfer, so a
// read this soon after a restart may show the count before it
constexpr uint32_t kCountLag = 8;

// GRP_MIN_SLACK takes a done's slack in the fourth cycle after its record,
// after the next instruction's read but possibly after an APB read that
// completes this soon. A deadline set by GRP_CMD ARM or a detect, or by a
// rearm this close to the done, is not known to the cycle.
constexpr uint32_t kSlackLag  = 8;
constexpr uint32_t kRearmNear = 2;

// A controller write to a forwarded register is taken this many cycles before
// its retire record (ak_cfg.rst 3.2); capture samples are kept a little longer
constexpr uint32_t kWindowTaken = 5;
constexpr uint32_t kFlowKept    = 8;

// The front end takes an APB write at the third edge before the one at which
// PREADY is sampled high (ak_cfg.rst 3.2)
constexpr uint32_t kApbTaken = 3;

// An AGC step for the sample presented at edge k acts at edge k + 10
// (ak_dfe.rst 8.5). Gain edges are kept a little longer than a step's lag.
constexpr uint32_t kAgcLag       = 10;
constexpr uint32_t kGainEdgeKept = 32;

// A disabled channel's DROP and sticky flags hold still once the samples in
// flight at the disable have been handled
constexpr uint32_t kDisableSettle = 8;

// Viterbi state area of a chained job, in words (ak_vit.rst 6)
constexpr int kVitStateWords = 236;

constexpr uint32_t kItcmBase  = 0x00000;
constexpr uint32_t kItcmBytes = 0x04000;
constexpr uint32_t kDtcmBase  = 0x10000;
constexpr uint32_t kDtcmBytes = 0x02000;
constexpr uint32_t kRegBase   = 0x20000;
constexpr uint32_t kRegBytes  = 0x01000;
constexpr uint32_t kBankBase  = 0x80000;
constexpr uint32_t kBankBytes = 0x01000;
constexpr uint32_t kMapEnd    = 0x100000;

// =============================================================================
// Encodings shared with the RTL
// =============================================================================

enum CtxState { kIdle = 0, kReady = 1, kRunning = 2, kWaiting = 3, kHalted = 4 };

enum FaultCause {
  kFaultNone      = 0,
  kFaultIllegal   = 1,
  kFaultMisalign  = 2,
  kFaultAccess    = 3,
  kFaultBankOwner = 4,
  kFaultBankTwice = 5,
  kFaultScalar    = 6,
  kFaultEbreak    = 7
};

enum OwnKind { kOwnFree = 0, kOwnGroup = 1, kOwnChan = 2 };

enum CplStatus { kCplDone = 0, kCplAborted = 1, kCplBounds = 2, kCplSaturated = 3, kCplRefused = 4 };

enum AbortCause { kCauseSw = 0, kCauseMiss = 1, kCauseBounds = 2, kCauseDma = 3, kCauseFault = 4 };

enum EventBit {
  kEvDetect0 = 0,
  kEvDetect1 = 1,
  kEvWmark0  = 2,
  kEvWmark1  = 3,
  kEvJob     = 4,
  kEvDma     = 5,
  kEvBank    = 6,
  kEvSw      = 7,
  kEvTimer0  = 8
};

enum AddrMode {
  kModeLinear   = 0,
  kModeStrided  = 1,
  kModeCircular = 2,
  kModeIndirect = 3,
  kModeBitRev   = 4,
  kModeDigitRev = 5,
  kModeFft      = 6
};

enum BankOp { kOpClaim = 0, kOpGive = 1, kOpRelease = 2 };

constexpr uint32_t kIrqAbort    = 1u << 0;
constexpr uint32_t kIrqMiss     = 1u << 1;
constexpr uint32_t kIrqFault    = 1u << 2;
constexpr uint32_t kIrqDebug    = 1u << 3;
constexpr uint32_t kIrqOverflow = 1u << 4;

// =============================================================================
// State records
// =============================================================================

struct Owner {
  int kind = kOwnFree;
  int id   = 0;
  bool operator==(const Owner &o) const { return kind == o.kind && (kind == kOwnFree || id == o.id); }
  bool operator!=(const Owner &o) const { return !(*this == o); }
  int encode() const { return (kind << 5) | (kind == kOwnFree ? 0 : id); }
};

struct Loop {
  uint32_t start = 0;
  uint32_t end   = 0;
  uint32_t count = 0;
};

struct Slot {
  uint32_t status = 0;
  uint32_t result[2] = {0, 0};
};

struct FaultRecord {
  int      cause = kFaultNone;
  uint32_t pc    = 0;
  uint32_t value = 0;
};

struct Context {
  int         state = kIdle;
  uint32_t    pc    = 0;
  uint32_t    x[32] = {};
  Loop        loop[2];
  uint32_t    desc[kDescs][2] = {};
  uint32_t    param[kParams]  = {};
  Slot        slot[kSlots];
  Slot        slot_before[kSlots];
  uint32_t    slot_time[kSlots] = {};
  uint32_t    pending = 0;
  uint32_t    repost_at[16] = {};
  uint32_t    repost_mask = 0;
  uint32_t    wait_mask = 0;
  uint32_t    wait_units = 0;
  uint32_t    ready_since = 0;
  uint32_t    retired_at = 0;
  int         outstanding[kUnits] = {};
  uint64_t    instret = 0;
  FaultRecord fault;

  // configuration registers
  int      group    = 0;
  uint32_t start_pc = 0;
  uint32_t start_sp = 0;
  uint32_t wake     = 0;
};

struct Group {
  uint32_t rel_deadline = 0;
  int      period       = 0;
  int      priority     = 0;
  bool     armed        = false;
  uint32_t deadline     = 0;
  int      epoch        = 0;
  uint32_t misses       = 0;
  uint32_t aborts       = 0;
  uint32_t aborted_at   = 0;
  int32_t  min_slack    = 0x7fffffff;
  bool     slack_known  = true;
  bool     deadline_known = false;
  uint32_t deadline_at  = 0;
  bool     done_seen    = false;
  uint32_t done_at      = 0;
  int      last_cause   = 0;
  uint32_t changed_at   = 0;
};

// Stream descriptor fields
struct Descriptor {
  int base  = 0;
  int step  = 0;
  int count = kBankWords;
  int lo    = 0;
  int hi    = kBankWords - 1;
  int bank  = 0;
  int mode  = kModeLinear;
  int dir   = 0;

  static Descriptor decode(uint32_t word0, uint32_t word1);
  uint32_t word0() const;
  uint32_t word1() const;
};

// One ticketed item in a bank's serving order
struct Ticket {
  bool  is_job = false;
  int   job_id = -1;
  int   op     = kOpClaim;
  int   group  = 0;
  int   target = 0;
  int   target_epoch = 0;
  bool  dropped = false;
};

struct Bank {
  uint32_t           word[kBankWords] = {};
  Owner              owner;
  Owner              home;
  std::deque<Ticket> queue;
};

struct Job {
  int      id    = 0;
  int      unit  = 0;
  int      op    = 0;
  int      ctx   = -1;
  int      group = 0;
  int      epoch = 0;
  int      slot  = 0;
  unsigned desc_mask = 0;
  uint32_t desc[kDescs][2] = {};
  uint32_t param[kParams]  = {};
};

// Result of running one job on the bank image
struct JobResult {
  int      status    = kCplDone;
  uint32_t result[2] = {0, 0};
  bool     modelled  = true;
  bool     abort_request = false;
};

// Capture channel of the front end
// One lead-port sample of a channel in HANDING or TRIGGERED, kept for a few
// cycles so that a controller release can be applied at the edge its owner
// took it
struct FlowRecord {
  uint32_t time    = 0;
  bool     dropped = false;
  uint32_t word[5] = {};
  bool     ovf_before = false;
  bool     irq_before = false;

  // channel before the sample, and the ring words it overwrote
  uint32_t wr_before = 0, fill_before = 0, intact_before = 0, age_before = 0, drop_before = 0;
  uint32_t flags_before = 0;
  int      old_bank[5] = {-1, -1, -1, -1, -1};
  uint32_t old_word[5] = {};
};

struct Channel {
  bool     enable  = false;
  int      state   = 0;
  uint32_t ports   = 0;
  int      group   = 0;
  int      bank[5] = {};
  uint32_t pre     = 0;
  uint32_t wmark   = 0;
  uint32_t wr      = 0;
  uint32_t base    = 0;
  uint32_t fill    = 0;
  uint32_t intact  = 0;
  uint32_t trig    = 0;
  uint32_t drop    = 0;
  bool     held    = false;
  uint32_t age     = 0;
  uint32_t held_pre = 0;
  uint32_t held_wr  = 0;

  // search point (ak_dfe.rst 3.10): FROM until the restart sample is taken,
  // then the next detector sample is decided from SEARCH; fires are muted
  // until that decision
  bool     search_from  = false;
  uint32_t search_index = 0;
  uint32_t search_edge  = 0;
  bool     search_decide = false;
  bool     search_mute  = false;
  bool     abort_wait = false;
  bool     wmark_flag = false;
  std::vector<std::pair<uint32_t, bool>> wmark_log;  // (time, flag before the change)
  uint32_t stat_flags = 0;
  uint32_t cfg_raw    = 0;
  uint32_t banks_raw  = 0;
  std::vector<FlowRecord> flow;

  // trigger bookkeeping
  bool     trigger_due  = false;
  uint32_t trigger_time = 0;
  bool     triggered    = false;
  uint32_t last_trigger = 0;
  uint32_t hold_since   = 0;
  uint32_t detect_edge  = 0;

  // detector
  uint32_t det_cfg      = 0;
  uint32_t det_thr      = 0;
  uint32_t enabled_at   = 0;
  uint32_t disabled_at  = 0;
  int64_t  delay_i[32]  = {};
  int64_t  delay_q[32]  = {};
  int64_t  win_cr[32]   = {};
  int64_t  win_ci[32]   = {};
  int64_t  win_p[32]    = {};
  uint32_t samples      = 0;
  int64_t  sum_cr       = 0;
  int64_t  sum_ci       = 0;
  int64_t  sum_p        = 0;
  int64_t  nf           = 0;
  int      det_state    = 0;
  uint32_t det_count    = 0;
  uint32_t fires        = 0;
  uint32_t settle       = 0;

  // AGC
  uint32_t agc_cfg      = 0;
  uint32_t agc_hi       = 0;
  uint32_t agc_lo       = 0;
};

// AGC step decided for one detector sample, applied at its edge
struct AgcStep {
  uint32_t edge      = 0;
  int      chan      = 0;
  uint32_t map       = 0;
  int      step      = 0;
  int      direction = 0;
};

// Gain words before an edge at which AGC steps or a GAIN write acted
struct GainEdge {
  uint32_t             edge    = 0;
  uint32_t             before  = 0;
  std::vector<AgcStep> steps;
  bool                 written = false;
  uint32_t             value   = 0;
};

enum ChannelState { kChanDisabled = 0, kChanArming = 1, kChanArmed = 2, kChanHanding = 3, kChanTriggered = 4 };

// One edge of the front end as the model handled it: the channels before
// the edge, the samples presented at it and what the edge changed elsewhere
struct CaptureEdge {
  uint32_t                             time = 0;
  std::array<Channel, kChannels>       before;
  uint32_t                             gain_before = 0;
  std::deque<AgcStep>                  agc_pending_before;
  std::deque<GainEdge>                 gain_log_before;
  bool                                 overflow_before = false;
  bool                                 sampled = false;
  uint32_t                             valid = 0;
  int                                  i_value[5] = {};
  int                                  q_value[5] = {};
  std::vector<std::array<uint32_t, 3>> words;   // bank, word, old value
  std::vector<std::pair<int, Owner>>   owners;  // bank, old owner
  std::vector<std::pair<int, int>>     posts;   // group, event
};

// One retired instruction as the retire trace shows it
struct Retire {
  uint32_t pc         = 0;
  uint32_t insn       = 0;
  bool     rd_we      = false;
  int      rd         = 0;
  uint32_t rd_value   = 0;
  bool     mem_we     = false;
  uint32_t mem_addr   = 0;
  uint32_t mem_strobe = 0;
  uint32_t mem_wdata  = 0;
};

// A leave or a record that a CTX_CTRL write still on its way may explain
struct Deferred {
  enum Kind { kLeave, kRun };
  int         ctx  = 0;
  Kind        kind = kLeave;
  uint32_t    time = 0;
  std::string text;
};

// Outcome of executing one instruction of a context
struct Step {
  enum Kind { kRetired, kRetry, kFaulted };
  Kind     kind = kRetired;
  Retire   rec;
  int      length = 4;
  int      fault = kFaultNone;
  uint32_t fault_value = 0;
  bool     yield = false;
  bool     stop  = false;
  bool     volatile_rd = false;
  bool     may_retry = false;
  bool     resource = false;
  bool     is_divide = false;
  bool     taken = false;
  uint32_t wait_mask = 0;
  uint32_t wait_units = 0;
  uint32_t next_pc = 0;

  // extra detail for the commit log
  bool     is_load  = false;
  uint32_t mem_addr = 0;
  int      mem_size = 0;
};

// =============================================================================
// Model
// =============================================================================

class Model {
 public:
  Model();

  void reset();
  void set_time(uint32_t now) {
    now_ = now;
    capture_advance(now);
    capture_due(now);
    timer_due(now);
  }
  uint32_t time() const { return now_; }
  void set_option(const std::string &name, int value);

  // memories
  void     write_byte(uint32_t addr, uint8_t value);
  void     write_word(uint32_t addr, uint32_t value);
  uint32_t read_word(uint32_t addr) const;
  uint16_t fetch_half(uint32_t addr) const;
  uint32_t bank_word(int bank, int word) const { return banks_[bank].word[word & (kBankWords - 1)]; }
  bool     word_known(uint32_t addr) const;

  // registers and APB
  int apb_write(uint32_t addr, uint32_t data, uint32_t strobe);
  int apb_read(uint32_t addr, uint32_t &data);

  // controller
  void start_context(int ctx);
  Step execute(int ctx, bool commit, const Retire *seen);
  int  retire(int ctx, const Retire &seen);
  const Context &context(int ctx) const { return ctx_[ctx]; }
  Context &context_mut(int ctx) { return ctx_[ctx]; }
  const Group &group(int g) const { return grp_[g]; }

  // events, completions, aborts
  void post_group(int group, int ev);
  void post_context(int ctx, int ev);
  int  complete(int unit, int ctx, int slot, int status, uint32_t r0, uint32_t r1);
  int  abort_seen(int group, int cause);
  int  abort_seen_set(uint32_t groups, const int *causes);
  int  abort_end(int group);
  void abort_group(int group, int cause);
  uint32_t aborting() const { return aborting_; }

  // jobs and banks
  JobResult run_job(const Job &job);
  int  agen(uint32_t word0, uint32_t word1, std::vector<uint32_t> &addr) const;
  int  address_stream(const Descriptor &d, std::vector<int> &addr) const;
  Owner bank_owner(int bank) const { return banks_[bank].owner; }
  void  force_owner(int bank, Owner owner) { banks_[bank].owner = owner; }
  void  owner_seen(int bank, int code, uint32_t edge);
  uint32_t detect_edge(int c) const { return chan_[c].detect_edge; }
  uint32_t gain_at(uint32_t edge) const;
  Owner owner_final(int bank) const;

  // standalone runs without a design
  int  pick_ready() const;
  int  complete_next();
  int  complete_unit(int unit, int ctx = -1);
  bool jobs_outstanding() const { return !jobs_.empty(); }
  void leave(int ctx, const Step &step);
  void take_unsure_step(int ctx);
  void wake_resource_waiters();
  std::vector<int> take_abort_requests();
  int  deadline_missed() const;

  // system memory behind the DMA unit; with no region declared every
  // address answers OKAY
  void     sysmem_region(uint32_t base, uint32_t bytes) { sysmem_regions_.push_back({base, bytes}); }
  void     sysmem_error(uint32_t addr) { sysmem_errors_.insert(addr & ~15u); }
  void     sysmem_clear();
  void     sysmem_write(uint32_t addr, uint32_t value) { sysmem_[addr & ~3u] = value; }
  uint32_t sysmem_read(uint32_t addr) const;

  // capture
  void sample_cycle(uint32_t valid, const int *i_value, const int *q_value);
  const Channel &channel(int c) const { return chan_[c]; }

  const std::string &error() const { return error_; }

 private:
  bool mismatch(const std::string &text);
  bool ranks_before(int a, int b) const;
  void note_killed_jobs(uint32_t groups);
  void settle_killed_save(const Job &job, int status, uint32_t r0, uint32_t r1);
  bool bank_load_volatile(uint32_t addr) const;
  void make_ready(int ctx);
  void rank_changed(int group) { grp_[group].changed_at = now_; }
  bool bank_access_ok(int ctx, uint32_t addr, bool &pending) const;
  void serve_banks();
  void serve_bank(int bank);
  void finish_job(int job_id);
  bool leave_is_legal(int ctx, std::string &why);
  Step execute_fault_view(int ctx);
  void apply_fault(int ctx, const Step &step);
  void compare(int ctx, const Retire &exp, const Retire &seen);

  using Effects = std::vector<std::function<void()>>;
  int  data_check(int ctx, uint32_t addr, int size, bool write, bool &pending) const;
  void store(int ctx, uint32_t addr, int size, uint32_t value);
  bool custom_task(int ctx, uint32_t insn, Step &s, bool &write_rd, uint32_t &rd_value, Effects &effects);
  bool custom_issue(int ctx, uint32_t insn, Step &s, Effects &effects);
  bool slot_has_port(int unit, int slot) const;
  uint32_t reg_read(uint32_t addr, bool &is_volatile);
  bool reg_write(uint32_t addr, uint32_t value);
  void capture_release_late(int c, uint32_t value);
  void capture_wmark_late(int c, uint32_t value);
  void capture_flow(int c, FlowRecord record, int *written);
  void capture_ring_back_late(int c);
  void capture_unapply_late_held(int c);
  void capture_search_point(int c, uint32_t index);
  void set_wmark_flag(int c, bool flag);
  int  reg_access(uint32_t addr, bool write) const;
  Owner op_result(int bank, const Ticket &t) const;
  Owner owner_before_kill(int group, int bank) const;
  int   epoch_before_kill(int target, int group) const;
  void  drop_issued_job(const Job &job);
  JobResult run_cmac(const Job &job);
  JobResult run_calu(const Job &job);
  JobResult run_vit(const Job &job);
  JobResult run_bit(const Job &job);
  JobResult run_dma(const Job &job);
  bool sysmem_ok(uint32_t beat) const;
  void capture_rearm(int group);
  void abort_start(uint32_t groups, const int *causes);
  bool abort_check_cause(int group, int cause);
  void abort_restart(int group);
  uint32_t group_contexts(int group) const;
  void reset_registers();
  void capture_update(int c);
  void capture_trigger(int c, bool held);
  void capture_trigger_request(int c);
  void capture_due(uint32_t now);
  void capture_advance(uint32_t now);
  void capture_log_edge(uint32_t now);
  void capture_foreign();
  void capture_store(int bank, int word, uint32_t value);
  void capture_post(int group, int ev);
  void capture_trig(int c, uint32_t value);
  void capture_trig_late(int c, uint32_t value);
  bool ring_seen_since(int c, Owner owner, uint32_t &edge) const;
  bool capture_leaves(int c, Owner owner) const;
  void detector_sample(int c, int i_value, int q_value);
  uint32_t agc_words(uint32_t base, const std::vector<AgcStep> &steps, bool written, uint32_t value) const;
  uint32_t agc_projected(uint32_t edge) const;
  void agc_due(uint32_t now);
  void gain_write(uint32_t taken, uint32_t value);
  bool ring_owned_by(int c, Owner owner) const;
  uint32_t ring_mask(int c) const;
  uint32_t bank_stat_word(int bank) const;
  void cfg_write(uint32_t offset, uint32_t value);
  uint32_t cfg_read(uint32_t offset, bool &is_volatile);
  bool     cfg_apb_settling(uint32_t offset) const;
  int  cfg_kind(uint32_t offset) const;
  int  cfg_access(uint32_t offset, bool write) const;
  bool breakpoint_hit(int ctx) const;
  void defer(int ctx, Deferred::Kind kind, const std::string &text);
  bool explain(int ctx, Deferred::Kind kind);
  void report_deferred();
  void settle_context(int ctx);
  uint32_t timer_period(int k) const;
  void timer_due(uint32_t now);
  void take_events(int ctx, uint32_t taken);
  void push_ticket(int bank, const Ticket &ticket);

  std::vector<uint8_t>            itcm_;
  std::vector<uint8_t>            dtcm_;
  std::array<Bank, kBanks>        banks_;
  std::array<Context, kContexts>  ctx_;
  std::array<Group, kGroups>      grp_;
  std::deque<Job>                 jobs_;
  std::map<uint32_t, uint32_t>    sysmem_;
  std::vector<std::pair<uint32_t, uint32_t>> sysmem_regions_;
  std::set<uint32_t>              sysmem_errors_;
  std::array<Channel, kChannels>  chan_;
  uint32_t                        gain_ = 0;
  std::deque<AgcStep>             agc_pending_;
  std::deque<GainEdge>            gain_log_;
  std::array<uint32_t, 1024>      cfg_regs_{};
  std::array<int, kBanks>         ticket_next_{};
  std::array<uint32_t, 4>         bp_pc_{};
  std::array<uint32_t, 4>         timer_due_{};
  std::vector<std::array<uint32_t, 3>> timer_posts_;
  std::array<uint32_t, 4>         bp_ctrl_{};
  std::array<uint32_t, kContexts> halted_at_{};
  uint32_t                        halted_idle_ = 0;
  uint32_t                        dma_stop_     = 0;
  uint32_t                        halt_pending_ = 0;
  uint32_t                        step_pending_ = 0;
  uint32_t                        step_unsure_  = 0;
  uint32_t                        resumed_      = 0;
  uint32_t                        halt_resumed_ = 0;
  std::array<uint32_t, kContexts> halt_resumed_at_{};
  uint32_t                        parked_       = 0;
  uint32_t                        aborting_     = 0;
  bool                            ctl_store_    = false;
  bool                            ctl_release_  = false;

  // Edges of the last few cycles, so that a controller store to CAP_TRIG can
  // act at the edge that took it. A change to capture state from outside the
  // sample flow in that window stops the replay.
  std::deque<CaptureEdge>         capture_log_;
  std::vector<std::pair<int, int>> replay_posts_;
  bool                            capture_replay_ = false;

  // A late ring return that applied a held trigger, kept for one cycle so
  // that an abort starting in the cycle of the record can undo it
  struct LateHeld {
    bool                    valid = false;
    uint32_t                at    = 0;
    uint32_t                edge  = 0;
    Channel                 before;
    std::vector<FlowRecord> redo;
    std::array<Owner, kBanks> owners{};
  };
  std::array<LateHeld, kChannels> late_held_{};
  bool                            foreign_seen_   = false;
  uint32_t                        foreign_at_     = 0;

  // Bank owners as ak_mem shows them and the edge from which each is shown,
  // fed by testbenches that see the bank status (ak_dfe.rst 3.2)
  bool                            owners_seen_  = false;
  std::array<Owner, kBanks>       seen_owner_{};
  std::array<uint32_t, kBanks>    seen_edge_{};

  // Banks each group owned when its last abort sequence started, and that
  // cycle. Older instructions of the group that retire during the sequence
  // access them as the owner, and their claims, gives and releases update
  // the set. Other groups' ownership checks in the first cycles still see
  // the group as final owner (interface section 8).
  std::array<uint32_t, kGroups>   killed_banks_{};
  std::array<uint32_t, kGroups>   killed_at_{};
  mutable int                     killed_view_  = -1;
  uint32_t                        resource_wait_ = 0;
  std::array<int, kGroups>        abort_cause_{};
  int                             next_job_id_ = 0;

  // Bank words that a killed job may have written, and the state areas of
  // killed Viterbi saves with the area that the whole job would have left
  // (ak_vit.rst section 6)
  struct KilledSave {
    int                   bank = 0;
    int                   offset = 0;
    std::vector<uint32_t> complete;
  };
  std::vector<uint8_t>            unknown_ = std::vector<uint8_t>(kBanks * kBankWords, 0);
  int                             unknown_count_ = 0;
  std::vector<KilledSave>         killed_saves_;

  uint32_t now_         = 0;
  int      running_     = -1;
  bool     last_yield_  = false;
  bool     last_stop_   = false;
  uint32_t irq_status_  = 0;
  uint32_t irq_enable_  = 0;
  uint32_t units_built_ = 0x3f;
  std::array<bool, kContexts>   div_pending_{};
  std::array<Retire, kContexts> div_record_{};
  int      check_pick_  = 1;
  uint32_t reg_error_from_ = 0;
  std::vector<int> expected_aborts_;
  std::vector<Deferred> deferred_;
  std::string error_;
  const Retire *seen_ = nullptr;
};

// =============================================================================
// Controller cycle estimate
// =============================================================================

// Issue cycles of each executed instruction on the single-issue controller,
// from the pipeline, divider, scalar bank and register window timing of the
// ak_ctl, ak_mem and ak_cfg documents. Stalls on an earlier instruction of the
// same context are charged to the instruction that waits.
class CtlTiming {
 public:
  static constexpr uint32_t kBankRead       = 5;
  static constexpr uint32_t kBankWrite      = 3;
  static constexpr uint32_t kBankRefused    = 2;
  static constexpr uint32_t kRegLocal       = 1;
  static constexpr uint32_t kRegForwarded   = 3;
  static constexpr uint32_t kDivide         = 34;
  static constexpr uint32_t kSwitch         = 1;
  static constexpr uint32_t kMulOperand     = 3;

  // Cycles from the issue of this step to the next issue, starting at `now`
  uint32_t charge(int ctx, const Step &step, uint32_t now);

  // Counters by cause, since construction
  uint64_t cycles = 0;
  uint64_t instructions = 0;
  uint64_t bank_cycles = 0;
  uint64_t reg_cycles = 0;
  uint64_t divide_cycles = 0;
  uint64_t hazard_cycles = 0;
  uint64_t redirect_cycles = 0;
  uint64_t switch_cycles = 0;

 private:
  struct Pending {
    int      load_rd = 0;
    bool     subword_store = false;
    int      divide_rd = 0;
    uint32_t divide_ready = 0;
    std::array<bool, 32>     written{};
    std::array<uint32_t, 32> written_at{};
  };
  std::array<Pending, kContexts> pending_{};
  int last_ctx_ = -1;
};

// =============================================================================
// Helpers used across files
// =============================================================================

uint32_t expand_compressed(uint16_t half, bool &legal);
std::string hex32(uint32_t value);

}  // namespace ak

#endif
