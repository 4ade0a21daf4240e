// =============================================================================
// ak_tb_test.svh : base test and firmware mailbox
// =============================================================================

// Firmware mailbox in DTCM, shared with dv/tests/cases/fw/ak_fw.h
localparam bit [ADDR_W-1:0] MBOX_STATE  = 20'h1_1F00;
localparam bit [ADDR_W-1:0] MBOX_TRIG   = 20'h1_1F08;
localparam bit [ADDR_W-1:0] MBOX_START  = 20'h1_1F0C;
localparam bit [ADDR_W-1:0] MBOX_STATUS = 20'h1_1F10;
localparam bit [ADDR_W-1:0] MBOX_RES0   = 20'h1_1F14;
localparam bit [ADDR_W-1:0] MBOX_RES1   = 20'h1_1F18;
localparam bit [ADDR_W-1:0] MBOX_DROP   = 20'h1_1F1C;
localparam bit [ADDR_W-1:0] MBOX_SIG    = 20'h1_1F20;
localparam bit [31:0]       FW_STACK    = 32'h1_1F00;

// Relative deadline of packet groups, far beyond any test
localparam bit [31:0]       PACKET_DEADLINE = 32'h0100_0000;

localparam bit [31:0]       ST_BOOT     = 32'h0;
localparam bit [31:0]       ST_READY    = 32'h1;
localparam bit [31:0]       ST_DONE     = 32'h2;
localparam bit [31:0]       ST_FAIL     = 32'hE;

// ===========================================================================
// Base test
// ===========================================================================

class ak_tb_test;

  ak_tb_env env;

  function new(ak_tb_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // Lets monitors see the last cycles before the summary, then holds every
  // bank's owner against the model once the block is quiet
  virtual task finish();
    env.wait_cycles(20);
    check_capture_counts();
    check_owners();
  endtask

  // Every live channel's CAP_WRIDX and CAP_DROP are read with the strobes
  // held, so that the capture monitor holds them against its counts
  task check_capture_counts();
`ifdef AK_TB_CAPTURE
    bit [31:0] data;
    bit        any = 0;
    if (!env.sys.rst_n) return;
    for (int chan = 0; chan < NUM_CHAN; chan++) any |= env.cap_mon.live[chan];
    if (!any) return;
    env.samples.pause();
    env.wait_cycles(16);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      if (!env.cap_mon.live[chan]) continue;
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_WRIDX), data);
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_DROP), data);
    end
    env.samples.resume();
`endif
  endtask

  // The owner is compared only when STATUS shows no job and no abort, and
  // with the strobes held, because a trigger may move a ring at any time.
  task check_owners();
    bit [31:0] data;
    int        owner;
    if (!env.model.active || !env.sys.rst_n) return;
    env.apb.peek(ak_tb_regs::STATUS, data);
    if (!data[2]) begin
      ak_tb_log::info("invariant: block not quiet at the end, final owners not compared");
      return;
    end
    env.samples.pause();
    env.wait_cycles(16);
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), data);
      owner = env.model.bank_owner(bank);
      ak_tb_log::check(data[6:0] == owner[6:0], $sformatf(
                       "invariant: bank %0d BANK_STAT 0x%08h, model owner kind %0d id %0d", bank,
                       data, owner[6:5], owner[4:0]));
    end
    env.samples.resume();
  endtask

  // Random word address inside a region
  static function bit [ADDR_W-1:0] random_addr(region_e rgn, int words);
    case (rgn)
      RGN_ITCM: return ITCM_BASE + ADDR_W'(4 * $urandom_range(words - 1));
      RGN_DTCM: return DTCM_BASE + ADDR_W'(4 * $urandom_range(words - 1));
      RGN_BANK: return ak_tb_regs::bank_word($urandom_range(NUM_BANK - 1), $urandom_range(words - 1));
      default: begin
        case ($urandom_range(3))
          0:       return 20'h0_4000 + ADDR_W'(4 * $urandom_range(32'h2fff));
          1:       return 20'h1_2000 + ADDR_W'(4 * $urandom_range(32'h37ff));
          2:       return 20'h2_1000 + ADDR_W'(4 * $urandom_range(32'h17bff));
          default: return 20'h9_0000 + ADDR_W'(4 * $urandom_range(32'h1bfff));
        endcase
      end
    endcase
  endfunction

  task read_expect(bit [ADDR_W-1:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    env.apb.peek(addr, data);
    ak_tb_log::check(data == expected, $sformatf("%s: 0x%05h read 0x%08h, expected 0x%08h", what,
                                                 addr, data, expected));
  endtask

  // Loads dv/tests/cases/fw/<name> and starts context 0 in group 1
  task boot_program(string name, int ctx = 0, int group = 1);
    bit ok;
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, {name, ".itcm.hex"}),
                       env.cfg.path(env.cfg.fw_dir, {name, ".dtcm.hex"}), ok);
    env.apb.poke(MBOX_STATE, ST_BOOT);
    env.apb.boot_ctx(ctx, 32'(ITCM_BASE), FW_STACK, group);
  endtask

  // Waits for the firmware to reach a state; a failure state ends the wait
  task wait_state(bit [31:0] state, int max_reads, output bit reached);
    bit [31:0] data;
    reached = 0;
    for (int n = 0; n < max_reads; n++) begin
      env.apb.peek(MBOX_STATE, data);
      if (data == state) begin
        reached = 1;
        return;
      end
      if (data == ST_FAIL) break;
      env.wait_cycles(32);
    end
    env.apb.peek(MBOX_SIG, data);
    ak_tb_log::error($sformatf("firmware did not reach state %0d (mailbox signature 0x%08h)", state,
                               data));
    report_state();
  endtask

  // Context and capture state for a failure report
  task report_state();
    bit [31:0] status;
    bit [31:0] events;
    bit [31:0] pc;
    bit [31:0] jobs;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), status);
      if (status[2:0] == 3'(CS_IDLE)) continue;
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_EVENTS), events);
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_FAULT_PC), pc);
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_JOBS), jobs);
      ak_tb_log::info($sformatf("state: ctx %0d CTX_STATUS 0x%08h CTX_EVENTS 0x%08h CTX_JOBS 0x%08h FAULT_PC 0x%08h",
                                ctx, status, events, jobs, pc));
    end
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), status);
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_FILL), events);
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_WRIDX), pc);
      ak_tb_log::info($sformatf("state: channel %0d CAP_STAT 0x%08h CAP_FILL %0d CAP_WRIDX %0d", chan,
                                status, events, pc));
    end
  endtask

endclass
