// =============================================================================
// ak_tb_scoreboard.svh : model and shadow-memory comparison
// =============================================================================

typedef enum int {
  RGN_ITCM,
  RGN_DTCM,
  RGN_REG,
  RGN_BANK,
  RGN_UNMAPPED
} region_e;

class ak_tb_scoreboard;

  ak_tb_model        model;
  ak_tb_invariant    inv;

  // Shadow of the memories as written over APB, by byte address of the word
  bit [31:0]         shadow[bit [ADDR_W-1:0]];

  // Words whose write met a reset: the value before and the value written
  bit [31:0]         maybe_old[bit [ADDR_W-1:0]];
  bit [31:0]         maybe_new[bit [ADDR_W-1:0]];
  bit                maybe_known[bit [ADDR_W-1:0]];
  bit                live[region_e];

  int unsigned       apb_checked;
  int unsigned       retire_checked;
  int unsigned       retire_mismatches;
  int unsigned       completions_checked;
  int unsigned       model_calls;
  bit                model_missing_reported;

  function new(ak_tb_model model);
    this.model = model;
    inv        = new(model);
    live[RGN_ITCM] = 0;
    live[RGN_DTCM] = 0;
    live[RGN_BANK] = 0;
    live[RGN_REG]  = 1;
  endfunction

  static function region_e region(bit [ADDR_W-1:0] addr);
    if (addr < 20'h0_4000) return RGN_ITCM;
    if (addr >= 20'h1_0000 && addr < 20'h1_2000) return RGN_DTCM;
    if (addr >= 20'h2_0000 && addr < 20'h2_1000) return RGN_REG;
    if (addr >= 20'h8_0000 && addr < 20'h9_0000) return RGN_BANK;
    return RGN_UNMAPPED;
  endfunction

  static function bit is_memory(region_e rgn);
    return rgn == RGN_ITCM || rgn == RGN_DTCM || rgn == RGN_BANK;
  endfunction

  // A region the design writes on its own is not compared with the shadow
  function void set_live(region_e rgn, bit value);
    live[rgn] = value;
  endfunction

  function void forget(bit [ADDR_W-1:0] addr);
    bit [ADDR_W-1:0] word = {addr[ADDR_W-1:2], 2'b00};
    if (shadow.exists(word)) shadow.delete(word);
  endfunction

  // ===========================================================================
  // APB
  // ===========================================================================

  // 1 when the interface rules force PSLVERR, 0 when they forbid it, -1 when
  // only the register map decides
  static function int apb_rule(bit write, bit [ADDR_W-1:0] addr, bit [3:0] strobe);
    region_e rgn = region(addr);
    if (addr[1:0] != 2'b00) return 1;
    if (rgn == RGN_UNMAPPED) return 1;
    if (write && strobe != 4'hf && !is_memory(rgn)) return 1;
    if (is_memory(rgn)) return 0;
    return -1;
  endfunction

  // A transfer that ends at an edge took effect after every instruction
  // whose record shows at that edge, so it reaches the model after the
  // retire monitor has passed that edge's records on.
  ak_apb_txn         held[$];
`ifdef AK_TB_CAPTURE
  ak_capture_monitor cap;
`endif
  longint            monitor_edge = -1;

  // Callers may reuse a transfer object, so a held one is copied
  function void apb_done(ak_apb_txn txn);
    ak_apb_txn copy;
    if (longint'(model.sys.cb.cycle) == monitor_edge) begin
      apply_apb(txn);
      return;
    end
    copy = new txn;
    held.push_back(copy);
  endfunction

  function void edge_done();
    monitor_edge = longint'(model.sys.cb.cycle);
    foreach (held[n]) apply_apb(held[n]);
    held.delete();
  endfunction

  function void apply_apb(ak_apb_txn txn);
    int        rule;
    int        expected;
    bit [31:0] model_data;
    bit        slverr;
    region_e   rgn;
    bit [ADDR_W-1:0] word;

    rgn    = region(txn.addr);
    word   = {txn.addr[ADDR_W-1:2], 2'b00};
    if (txn.status == APB_RESET || txn.status == APB_TIMEOUT) begin
      if (txn.write && is_memory(rgn) && apb_rule(1, txn.addr, txn.strobe) == 0) begin
        bit [31:0] value = shadow.exists(word) ? shadow[word] : 32'h0;
        maybe_known[word] = shadow.exists(word);
        maybe_old[word]   = value;
        for (int n = 0; n < 4; n++) if (txn.strobe[n]) value[8*n+:8] = txn.wdata[8*n+:8];
        maybe_new[word]   = value;
        forget(txn.addr);
      end
      return;
    end
    slverr = txn.status == APB_SLVERR;
    apb_checked++;
`ifdef AK_TB_CAPTURE
    if (cap != null) cap.apb(txn.write, txn.addr, txn.wdata, txn.rdata, slverr);
`endif
    if (txn.write && !slverr) inv.apb_write(txn.addr, txn.wdata);

    // A word left uncertain by a reset reads as either value and is then
    // adopted by the shadow and the model
    if (!txn.write && !slverr && maybe_old.exists(word)) begin
      // Without a known old value only a whole-word write can be checked
      ak_tb_log::check(!maybe_known[word] || txn.rdata === maybe_new[word] ||
                       txn.rdata === maybe_old[word],
                       $sformatf("reset: 0x%05h read 0x%08h, neither 0x%08h before nor 0x%08h written",
                                 txn.addr, txn.rdata, maybe_old[word], maybe_new[word]));
      shadow[word] = txn.rdata;
      if (model.active) model.load_word(word, txn.rdata);
      maybe_old.delete(word);
      maybe_new.delete(word);
      maybe_known.delete(word);
      return;
    end
    if (txn.write && maybe_old.exists(word)) begin
      maybe_old.delete(word);
      maybe_new.delete(word);
      maybe_known.delete(word);
    end

    // Interface rules
    rule = apb_rule(txn.write, txn.addr, txn.strobe);
    if (rule >= 0) begin
      ak_tb_log::check(slverr === rule[0], $sformatf("apb: PSLVERR %0d, expected %0d for %s",
                                                    slverr, rule, txn.text()));
    end
    if (slverr && !txn.write) begin
      ak_tb_log::check(txn.rdata === 32'h0, $sformatf("apb: read with error returned data: %s",
                                                     txn.text()));
    end

    // Shadow memory
    if (!slverr && is_memory(rgn)) begin
      if (txn.write) begin
        bit [31:0] value = shadow.exists(word) ? shadow[word] : 32'h0;
        bit known = shadow.exists(word) || txn.strobe == 4'hf;
        for (int n = 0; n < 4; n++) if (txn.strobe[n]) value[8*n+:8] = txn.wdata[8*n+:8];
        if (known) shadow[word] = value;
      end else if (shadow.exists(word) && !live[rgn]) begin
        ak_tb_log::check(txn.rdata === shadow[word],
                         $sformatf("apb: read 0x%05h returned 0x%08h, written 0x%08h", txn.addr,
                                   txn.rdata, shadow[word]));
      end
    end

    // Reference model
    if (!model.active) return;
    model_calls++;
    model.sync();
    if (txn.write) begin
      expected = model.apb_write(txn.addr, txn.wdata, txn.strobe);
      ak_tb_log::check(expected == int'(slverr),
                       $sformatf("apb: PSLVERR %0d, model expects %0d for %s", slverr, expected,
                                 txn.text()));
    end else begin
      expected = model.apb_read(txn.addr, model_data);
      if (expected != 2) begin
        ak_tb_log::check(expected == int'(slverr),
                         $sformatf("apb: PSLVERR %0d, model expects %0d for %s", slverr,
                                   expected, txn.text()));
        // Memory is compared where the testbench wrote it and the design does
        // not write it on its own
        if (!slverr && (!is_memory(rgn) || (!live[rgn] && shadow.exists(word)))) begin
          ak_tb_log::check(txn.rdata === model_data,
                           $sformatf("apb: read 0x%05h returned 0x%08h, model 0x%08h",
                                     txn.addr, txn.rdata, model_data));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Retire trace
  // ===========================================================================

  function void tick();
    model.sync();
  endfunction

  function void retire(retire_t rec);
    int verdict;
    inv.retire(rec);
`ifdef AK_TB_CAPTURE
    if (cap != null) cap.store(rec);
`endif
    verdict = model.retire(rec);
    if (verdict < 0) return;
    retire_checked++;
    if (verdict != 0) begin
      retire_mismatches++;
      ak_tb_log::error($sformatf("retire: ctx %0d pc 0x%05h insn 0x%08h: %s", rec.ctx, rec.pc,
                                 rec.insn, model.error_text()));
    end else begin
      ak_tb_log::checks++;
    end
  endfunction

  // ===========================================================================
  // Completions
  // ===========================================================================

  // The model answers 2 for a unit it does not model
  function void completion(cpl_t cpl);
    int verdict;
    inv.completion(cpl);
    verdict = model.complete(cpl);
    if (verdict < 0) return;
    if (verdict == 2) begin
      ak_tb_log::info($sformatf("completion: unit %0d is not in the model, not compared", cpl.unit));
      return;
    end
    completions_checked++;
    ak_tb_log::check(verdict == 0, $sformatf("completion: unit %0d ctx %0d slot %0d: %s",
                                             cpl.unit, cpl.ctx, cpl.slot, model.error_text()));
  endfunction

  // Model options are set again after every reset
  int                check_pick;
  int                units_built = -1;

  // ===========================================================================
  // Aborts
  // ===========================================================================

  int unsigned       aborts_started;
  int unsigned       aborts_restarted;

  // Every group of one sequence goes to the model in one call, so that the
  // epochs of the whole set advance before any bank is served
  function void abort_first_set(bit [NUM_GROUP-1:0] groups, int causes[NUM_GROUP]);
    int verdict;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (!groups[g]) continue;
      aborts_started++;
      inv.abort_first(g);
    end
    verdict = model.abort_set(groups, causes);
    if (verdict < 0) return;
    ak_tb_log::check(verdict == 0, $sformatf("abort: groups 0x%08h not due in the model: %s",
                                             groups, model.error_text()));
  endfunction

  function void abort_restart(int group);
    int verdict;
    aborts_restarted++;
    inv.abort_restart(group);
    verdict = model.abort_end(group);
    if (verdict < 0) return;
    ak_tb_log::check(verdict == 0, $sformatf("abort: restart of group %0d: %s", group,
                                             model.error_text()));
  endfunction

  function void reset();
    inv.reset();
    model.reset();
    model.option("check_pick", check_pick);
    if (units_built >= 0) model.option("units_built", units_built);
  endfunction

  // A check that needs the model fails when the model is not there
  function bit need_model(string what);
    if (model.active) return 1;
    ak_tb_log::error($sformatf("%s needs the reference model, which is not in this build", what));
    return 0;
  endfunction

endclass
