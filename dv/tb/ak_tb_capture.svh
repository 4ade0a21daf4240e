// =============================================================================
// ak_tb_capture.svh : capture trace monitor, every sample accounted for
// =============================================================================

`ifdef AK_TB_CAPTURE

// Holds the capture trace of interface section 10 against the samples
// presented at the ports. For each lead-port strobe of a live channel every
// port of the channel must show exactly one write of that channel, to its
// ring bank at the next index with the sample presented, or a drop bit.
// Nothing may be written or dropped without such a strobe. Written and
// dropped counts are held against CAP_WRIDX and CAP_DROP read over APB
// while the ports are quiet, and the bank of every write must have the
// channel as its home in bank_stat and, by the reference model, be owned
// by the channel or by a group it was handed to.
class ak_capture_monitor;

  localparam int LATENCY = 3;
  localparam int QUIET   = 8;

  virtual ak_trace_if  trc;
  virtual ak_sample_if smp;
  ak_tb_model          model;

  // Channel setup, from APB writes and controller stores
  bit [NUM_SPORT-1:0]  ports[NUM_CHAN];
  int                  banks[NUM_CHAN][NUM_SPORT];

  // Counts since the channel last went live
  bit                  live[NUM_CHAN];
  int unsigned         written[NUM_CHAN];
  int unsigned         dropped[NUM_CHAN];
  longint              last_strobe[NUM_CHAN];
  longint              edge_count;

  // Samples presented at the last LATENCY edges, oldest first
  bit [NUM_SPORT-1:0]            past_valid[$];
  bit [NUM_SPORT-1:0][ADC_W-1:0] past_i[$];
  bit [NUM_SPORT-1:0][ADC_W-1:0] past_q[$];

  // Bank owners last told to the model
  int                  shown_owner[NUM_BANK];

  // Totals for the summary
  longint              total_written;
  longint              total_dropped;
  int unsigned         counts_checked;
  int unsigned         owners_checked;

  function new(virtual ak_trace_if trc, virtual ak_sample_if smp, ak_tb_model model);
    this.trc   = trc;
    this.smp   = smp;
    this.model = model;
    for (int bank = 0; bank < NUM_BANK; bank++) shown_owner[bank] = -1;
    clear();
  endfunction

  function void clear();
    for (int c = 0; c < NUM_CHAN; c++) begin
      ports[c]       = '0;
      live[c]        = 0;
      written[c]     = 0;
      dropped[c]     = 0;
      last_strobe[c] = -QUIET;
      for (int p = 0; p < NUM_SPORT; p++) banks[c][p] = 0;
    end
    past_valid.delete();
    past_i.delete();
    past_q.delete();
  endfunction

  // ===========================================================================
  // Channel setup and register reads
  // ===========================================================================

  function void setup_write(bit [ADDR_W-1:0] addr, bit [31:0] data);
    int c;
    if (addr < ak_tb_regs::CAP_BASE || addr >= ak_tb_regs::CAP_BASE + NUM_CHAN * ak_tb_regs::CAP_STRIDE) return;
    c = int'((addr - ak_tb_regs::CAP_BASE) / ak_tb_regs::CAP_STRIDE);
    case (8'(addr - ak_tb_regs::cap_reg(c, 8'h00)))
      ak_tb_regs::CAP_CFG:   ports[c] = data[NUM_SPORT-1:0];
      ak_tb_regs::CAP_BANKS: for (int p = 0; p < NUM_SPORT; p++) banks[c][p] = int'(data[4*p+:4]);
      default: ;
    endcase
  endfunction

  function void apb(bit write, bit [ADDR_W-1:0] addr, bit [31:0] wdata, logic [31:0] rdata, bit slverr);
    int c;
    bit quiet;
    if (slverr) return;
    if (write) begin
      setup_write(addr, wdata);
      return;
    end
    if (addr < ak_tb_regs::CAP_BASE || addr >= ak_tb_regs::CAP_BASE + NUM_CHAN * ak_tb_regs::CAP_STRIDE) return;
    c = int'((addr - ak_tb_regs::CAP_BASE) / ak_tb_regs::CAP_STRIDE);
    quiet = live[c] && edge_count - last_strobe[c] > QUIET;
    if (!quiet) return;
    case (8'(addr - ak_tb_regs::cap_reg(c, 8'h00)))
      ak_tb_regs::CAP_WRIDX: begin
        counts_checked++;
        ak_tb_log::check(rdata[15:0] === 16'(written[c]), $sformatf(
                         "capture: channel %0d CAP_WRIDX %0d, %0d samples written by the trace", c,
                         rdata[15:0], written[c]));
      end
      ak_tb_regs::CAP_DROP: begin
        counts_checked++;
        ak_tb_log::check(rdata === 32'(dropped[c]), $sformatf(
                         "capture: channel %0d CAP_DROP %0d, %0d samples dropped by the trace", c, rdata,
                         dropped[c]));
      end
      default: ;
    endcase
  endfunction

  // A controller store to a setup register counts from its retire record.
  // Setup registers take writes only while the channel is disabled, so the
  // exact cycle does not matter.
  function void store(retire_t rec);
    if (rec.valid === 1'b1 && rec.mem_we === 1'b1 && rec.mem_strobe == 4'hF) begin
      setup_write(rec.mem_addr, rec.mem_wdata);
    end
  endfunction

  // ===========================================================================
  // Cycle check
  // ===========================================================================

  function bit owned(int bank, int c);
    int owner;
    if (!model.active) return 1;
    owner = model.bank_owner(bank);
    owners_checked++;
    return (owner[6:5] == 2'(OWN_CHAN) && owner[4:0] == 5'(c)) || owner[6:5] == 2'(OWN_GROUP);
  endfunction

  function void check_cycle(capture_trace_t rec, bank_stat_t [NUM_BANK-1:0] stat);
    bit [NUM_SPORT-1:0] seen_wr = '0;
    bit [NUM_CHAN-1:0][NUM_SPORT-1:0] seen_drop = '0;
    bit [NUM_SPORT-1:0]            valid = past_valid[0];
    bit [NUM_SPORT-1:0][ADC_W-1:0] value_i = past_i[0];
    bit [NUM_SPORT-1:0][ADC_W-1:0] value_q = past_q[0];

    if ($isunknown(rec)) begin
      ak_tb_log::error("capture: capture trace has unknown bits");
      return;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      int lead = -1;
      bit dropping;
      bit writing;
      if (!rec.live[c]) begin
        live[c] = 0;
        continue;
      end
      if (!live[c]) begin
        live[c]    = 1;
        written[c] = 0;
        dropped[c] = 0;
      end
      for (int p = NUM_SPORT - 1; p >= 0; p--) if (ports[c][p]) lead = p;
      if (lead < 0 || !valid[lead]) continue;
      last_strobe[c] = edge_count;
      dropping = rec.drop[c][lead];
      writing  = 0;
      for (int p = 0; p < NUM_SPORT; p++) begin
        bit wr_here;
        if (!ports[c][p]) continue;
        // A port named by both channels is written by channel 0 alone while
        // channel 0 is live, and channel 1 shows only its drop bit there
        if (c == 1 && rec.live[0] && ports[0][p]) begin
          ak_tb_log::check(rec.drop[c][p] === dropping, $sformatf(
                           "capture: channel %0d drop bits 0x%02h not all or none of its ports", c, rec.drop[c]));
          seen_drop[c][p] = rec.drop[c][p];
          continue;
        end
        wr_here = rec.wr[p].valid === 1'b1 && rec.wr[p].chan === CHAN_W'(c);
        ak_tb_log::check(wr_here !== rec.drop[c][p], $sformatf(
                         "capture: channel %0d port %0d strobe with %s", c, p,
                         wr_here ? "both a write and a drop" : "neither a write nor a drop"));
        ak_tb_log::check(rec.drop[c][p] === dropping, $sformatf(
                         "capture: channel %0d drop bits 0x%02h not all or none of its ports", c, rec.drop[c]));
        seen_drop[c][p] = rec.drop[c][p];
        if (!wr_here) continue;
        seen_wr[p] = 1;
        writing    = 1;
        ak_tb_log::check(rec.wr[p].bank === BANK_W'(banks[c][p]) && rec.wr[p].word === WORD_AW'(written[c] % 1024) &&
                         rec.wr[p].data === {value_q[p], 4'h0, value_i[p], 4'h0}, $sformatf(
                         "capture: channel %0d port %0d wrote 0x%08h to bank %0d word %0d, expected 0x%08h to bank %0d word %0d",
                         c, p, rec.wr[p].data, rec.wr[p].bank, rec.wr[p].word,
                         {value_q[p], 4'h0, value_i[p], 4'h0}, banks[c][p], written[c] % 1024));
        ak_tb_log::check(!$isunknown(stat[rec.wr[p].bank].home) && stat[rec.wr[p].bank].home.kind === OWN_CHAN &&
                         int'(stat[rec.wr[p].bank].home.id) == c,
                         $sformatf("capture: channel %0d wrote bank %0d whose home is kind %0d id %0d", c,
                                   rec.wr[p].bank, stat[rec.wr[p].bank].home.kind, stat[rec.wr[p].bank].home.id));
        ak_tb_log::check(owned(int'(rec.wr[p].bank), c), $sformatf(
                         "capture: channel %0d wrote bank %0d, owned by kind %0d id %0d in the model", c,
                         rec.wr[p].bank, model.bank_owner(int'(rec.wr[p].bank)) >> 5,
                         model.bank_owner(int'(rec.wr[p].bank)) & 31));
      end
      // A lead strobe that is not dropped is a written sample, and the index
      // steps on a write lost to the other channel too
      if (dropping) begin
        dropped[c]++;
        total_dropped++;
      end else begin
        written[c]++;
        if (writing) total_written++;
      end
    end

    for (int p = 0; p < NUM_SPORT; p++) begin
      if (rec.wr[p].valid && !seen_wr[p]) begin
        ak_tb_log::error($sformatf("capture: port %0d written by channel %0d without a strobe of a live channel",
                                   p, rec.wr[p].chan));
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rec.drop[c] & ~seen_drop[c]) begin
        ak_tb_log::error($sformatf("capture: channel %0d drop bits 0x%02h without a strobe", c, rec.drop[c]));
      end
    end
  endfunction

  task run();
    forever begin
      @(trc.cb);
      edge_count++;
      if (!trc.cb.rst_n) begin
        clear();
        for (int bank = 0; bank < NUM_BANK; bank++) shown_owner[bank] = -1;
        continue;
      end

      // The model ends ARMING and HANDING two edges after these
      // (ak_dfe.rst 3.2)
      for (int bank = 0; bank < NUM_BANK; bank++) begin
        if (int'(trc.cb.bank_stat[bank].owner) == shown_owner[bank]) continue;
        shown_owner[bank] = int'(trc.cb.bank_stat[bank].owner);
        model.owner_seen(bank, shown_owner[bank]);
      end
      past_valid.push_back(smp.mon.valid);
      past_i.push_back(smp.mon.sample_i);
      past_q.push_back(smp.mon.sample_q);
      if (past_valid.size() <= LATENCY) continue;
      check_cycle(trc.cb.cap, trc.cb.bank_stat);
      void'(past_valid.pop_front());
      void'(past_i.pop_front());
      void'(past_q.pop_front());
    end
  endtask

  function string text();
    return $sformatf("capture: %0d samples written and %0d dropped by the trace, %0d counts and %0d owners checked",
                     total_written, total_dropped, counts_checked, owners_checked);
  endfunction

endclass

`endif
