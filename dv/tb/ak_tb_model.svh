// =============================================================================
// ak_tb_model.svh : reference model wrapper
// =============================================================================

// Every call is a no-op that reports "absent" when the model is not compiled
// in, so callers must count a missing model as a failed check.
class ak_tb_model;

  bit               active;
  virtual ak_sys_if sys;

  // The model's time is the number of the edge since the first one that
  // sampled i_rst_n high. Every caller syncs it at its own edge before a
  // call, so it never depends on the order of threads within one edge.
  longint           release_edge;
  longint           last_time;

  function new(bit enable, virtual ak_sys_if sys);
`ifdef AK_TB_MODEL
    active = enable;
`else
    active = 0;
`endif
    this.sys  = sys;
    last_time = -1;
  endfunction

  function void released();
    release_edge = longint'(sys.cb.cycle) + 1;
    last_time    = -1;
  endfunction

  function void sync();
    longint now = longint'(sys.cb.cycle) - release_edge;
    if (now > last_time) begin
      last_time = now;
      set_time(32'(now));
    end
  endfunction

  function void reset();
`ifdef AK_TB_MODEL
    if (active) ak_model_reset();
`endif
  endfunction

  function void option(string name, int value);
`ifdef AK_TB_MODEL
    if (active) ak_model_option(name, value);
`endif
  endfunction

  // A bank owner that the bank status shows from the edge before the
  // caller's, as a clocking block samples it
  function void owner_seen(int bank, int owner);
`ifdef AK_TB_MODEL
    if (active) begin
      sync();
      ak_model_owner_seen(bank, owner, 32'(last_time - 1));
    end
`endif
  endfunction

  function void set_time(int unsigned now);
`ifdef AK_TB_MODEL
    if (active) ak_model_set_time(now);
`endif
  endfunction

  function string error_text();
`ifdef AK_TB_MODEL
    if (active) return ak_model_error();
`endif
    return "model absent";
  endfunction

  // ===========================================================================
  // Memories and registers
  // ===========================================================================

  function void load_word(bit [ADDR_W-1:0] addr, bit [31:0] data);
`ifdef AK_TB_MODEL
    if (active) ak_model_load_word(32'(addr), data);
`endif
  endfunction

  function bit [31:0] read_word(bit [ADDR_W-1:0] addr);
`ifdef AK_TB_MODEL
    if (active) return ak_model_read_word(32'(addr));
`endif
    return '0;
  endfunction

  function bit word_known(bit [ADDR_W-1:0] addr);
`ifdef AK_TB_MODEL
    if (active) return ak_model_word_known(32'(addr)) != 0;
`endif
    return 1'b1;
  endfunction

  // Expected PSLVERR, or -1 without a model
  function int apb_write(bit [ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strobe);
`ifdef AK_TB_MODEL
    if (active) return ak_model_apb_write(32'(addr), data, 32'(strobe));
`endif
    return -1;
  endfunction

  // Expected PSLVERR, 2 for volatile data, or -1 without a model
  function int apb_read(bit [ADDR_W-1:0] addr, output bit [31:0] data);
    int unsigned value;
    data = '0;
`ifdef AK_TB_MODEL
    if (active) begin
      int verdict;
      verdict = ak_model_apb_read(32'(addr), value);
      data = value;
      return verdict;
    end
`endif
    return -1;
  endfunction

  // ===========================================================================
  // Controller
  // ===========================================================================

  // 0 on a match, 1 on a mismatch, -1 without a model
  function int retire(retire_t rec);
`ifdef AK_TB_MODEL
    if (active) begin
      return ak_model_retire(int'(rec.ctx), rec.pc, rec.insn, int'(rec.rd_we), int'(rec.rd),
                             rec.rd_value, int'(rec.mem_we), 32'(rec.mem_addr),
                             32'(rec.mem_strobe), rec.mem_wdata);
    end
`endif
    return -1;
  endfunction

  function int ctx_state(int ctx);
`ifdef AK_TB_MODEL
    if (active) return ak_model_ctx_state(ctx);
`endif
    return -1;
  endfunction

  function bit [31:0] reg_value(int ctx, int rd);
`ifdef AK_TB_MODEL
    if (active) return ak_model_reg(ctx, rd);
`endif
    return '0;
  endfunction

  // ===========================================================================
  // Events, completions, aborts, samples
  // ===========================================================================

  function void post_event(int group, int ev);
`ifdef AK_TB_MODEL
    if (active) ak_model_event(group, ev);
`endif
  endfunction

  function int complete(cpl_t cpl);
`ifdef AK_TB_MODEL
    if (active) begin
      return ak_model_complete(int'(cpl.unit), int'(cpl.ctx), int'(cpl.slot), int'(cpl.status),
                               cpl.result[0], cpl.result[1]);
    end
`endif
    return -1;
  endfunction

  function int abort(int group, int cause);
`ifdef AK_TB_MODEL
    if (active) return ak_model_abort(group, cause);
`endif
    return -1;
  endfunction

  function int abort_set(bit [NUM_GROUP-1:0] groups, int causes[NUM_GROUP]);
`ifdef AK_TB_MODEL
    if (active) return ak_model_abort_set(32'(groups), causes);
`endif
    return -1;
  endfunction

  function int abort_end(int group);
`ifdef AK_TB_MODEL
    if (active) return ak_model_abort_end(group);
`endif
    return -1;
  endfunction

  // One call per cycle with any strobe high, every port as presented
  function void sample_cycle(bit [NUM_SPORT-1:0] valid, int i_value[NUM_SPORT],
                             int q_value[NUM_SPORT]);
`ifdef AK_TB_MODEL
    if (active) ak_model_sample_cycle(int'(valid), i_value, q_value);
`endif
  endfunction

  function bit [31:0] result(int ctx, int slot, int word);
`ifdef AK_TB_MODEL
    if (active) return ak_model_result(ctx, slot, word);
`endif
    return '0;
  endfunction

  // Gain words after an edge no later than the model's time, packed as GAIN
  function bit [31:0] gain(int unsigned at);
`ifdef AK_TB_MODEL
    if (active) return ak_model_gain(at);
`endif
    return '0;
  endfunction

  function int bank_owner(int bank);
`ifdef AK_TB_MODEL
    if (active) return ak_model_bank_owner(bank);
`endif
    return -1;
  endfunction

endclass
