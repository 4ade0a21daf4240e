// =============================================================================
// tb_dfe.sv : front end unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;

  import ak_pkg::*;
  import dfe_tb_pkg::*;

  localparam int RING = 1024;
  localparam int WATCHDOG = 400000;
  localparam logic [19:0] CH_BASE[2] = '{20'h2_0900, 20'h2_0940};
  localparam logic [19:0] A_GAIN = 20'h2_0980;
  localparam int NF_LAG = 6;
  localparam int DECISION_LAG = 9;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic           [ NUM_SPORT-1:0]             sample_valid;
  logic           [ NUM_SPORT-1:0][ ADC_W-1:0] sample_i;
  logic           [ NUM_SPORT-1:0][ ADC_W-1:0] sample_q;
  logic           [  NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                                        gain_strobe;
  cap_wr_t        [ NUM_SPORT-1:0]             cap_wr;
  logic           [ NUM_SPORT-1:0][CHAN_W-1:0] cap_chan;
  cap_own_t       [  NUM_CHAN-1:0]             cap_own;
  bank_stat_t     [  NUM_BANK-1:0]             bank_stat;
  logic           [  NUM_CHAN-1:0]             chan_home;
  ev_post_t       [2*NUM_CHAN-1:0]             ev_post;
  kill_t                                       kill;
  logic                                        rearm_valid;
  logic           [ NUM_GROUP-1:0]             rearm_groups;
  bus_req_t                                    req;
  bus_rsp_t                                    rsp;
  logic                                        overflow;
  capture_trace_t                              cap_trace;

  ak_dfe dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i    (sample_i),
      .i_sample_q    (sample_q),
      .o_gain_word   (gain_word),
      .o_gain_strobe (gain_strobe),
      .o_cap_wr      (cap_wr),
      .o_cap_chan    (cap_chan),
      .o_cap_own     (cap_own),
      .i_bank_stat   (bank_stat),
      .i_chan_home   (chan_home),
      .o_ev_post     (ev_post),
      .i_kill        (kill),
      .i_rearm_valid (rearm_valid),
      .i_rearm_groups(rearm_groups),
      .i_reg_req     (req),
      .o_reg_rsp     (rsp),
      .o_overflow    (overflow),
      .o_cap_trace   (cap_trace)
  );

  // ===========================================================================
  // Models
  // ===========================================================================

  dfe_chan_model model          [2];
  bit            bus_trig       [2];
  int unsigned   fire_due       [2]                 [$];
  int unsigned   det_start      [2];
  bit            capture_late   [2];
  int unsigned   edge_count = 0;
  int            gain           [4] = '{0, 0, 0, 0};
  dfe_det_model  det            [2];
  exp_wr_t       expq           [5]                 [$];
  int            errors = 0;
  int            disable_edge   [2] = '{-1, -1};
  int            fire_edge      [2] = '{-1, -1};
  int            dwell_edge     [2] = '{-1, -1};

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic bit any_valid();
    bit v;
    v = 0;
    for (int p = 0; p < NUM_SPORT; p++) v |= (cap_wr[p].valid !== 1'b0);
    for (int c = 0; c < NUM_CHAN; c++) v |= (cap_own[c].valid !== 1'b0);
    for (int s = 0; s < 2 * NUM_CHAN; s++) v |= (ev_post[s].valid !== 1'b0);
    return v;
  endfunction

  // ===========================================================================
  // Memory side: owners, ring contents, ownership requests
  // ===========================================================================

  owner_t        owner           [NUM_BANK];
  owner_t        home            [NUM_BANK];
  logic   [31:0] mem             [NUM_BANK] [RING];
  int            own_latency = 1;
  typedef struct {
    int       due;
    int       chan;
    cap_own_t op;
  } own_item_t;
  own_item_t own_q[$];

  function automatic owner_t mk_owner(own_kind_e kind, int id);
    owner_t o;
    o.kind = kind;
    o.id   = GROUP_W'(id);
    return o;
  endfunction

  function automatic void apply_own(int chan, cap_own_t op);
    for (int b = 0; b < NUM_BANK; b++) begin
      case (op.op)
        COP_BIND: begin
          if (op.banks[b] && owner[b].kind == OWN_FREE) begin
            owner[b] = mk_owner(OWN_CHAN, chan);
            home[b]  = mk_owner(OWN_CHAN, chan);
          end
        end
        COP_HAND: begin
          if (owner[b] == mk_owner(OWN_CHAN, chan)) begin
            owner[b] = mk_owner(OWN_GROUP, op.group);
          end
        end
        COP_UNBIND: begin
          if (home[b] == mk_owner(OWN_CHAN, chan)) begin
            home[b] = mk_owner(OWN_FREE, 0);
            if (owner[b] == mk_owner(OWN_CHAN, chan)) owner[b] = mk_owner(OWN_FREE, 0);
          end
        end
        default: fail("unknown capture ownership operation");
      endcase
    end
    if (op.op == COP_HAND) model[chan].handed();
  endfunction

  // Banks owned by the packet group go back to the channel
  function automatic void return_ring(int chan);
    for (int b = 0; b < NUM_BANK; b++) begin
      if (home[b] == mk_owner(OWN_CHAN, chan) && owner[b].kind == OWN_GROUP) begin
        owner[b] = mk_owner(OWN_CHAN, chan);
      end
    end
  endfunction

  kill_t kill_prev;
  int detects[2];
  int wmarks[2];
  int overflows;
  int writes_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANK; b++) begin
        owner[b] = mk_owner(OWN_FREE, 0);
        home[b]  = mk_owner(OWN_FREE, 0);
      end
      own_q.delete();
      if (any_valid() || overflow !== 1'b0 || gain_strobe !== 1'b0 || gain_word !== '0 ||
          rsp.ready !== 1'b0 || rsp.rvalid !== 1'b0) begin
        fail("output not idle in reset");
      end
    end else begin
      // Capture writes against the expected stream
      for (int p = 0; p < NUM_SPORT; p++) begin
        if (cap_wr[p].valid) begin
          exp_wr_t e;
          writes_seen++;
          if (home[cap_wr[p].bank] !== mk_owner(OWN_CHAN, cap_chan[p])) begin
            fail($sformatf(
                 "port %0d writes bank %0d whose home is not channel %0d",
                 p,
                 cap_wr[p].bank,
                 cap_chan[p]
                 ));
          end
          if (expq[p].size() == 0) begin
            fail($sformatf("port %0d: unexpected write word %0d", p, cap_wr[p].word));
          end else begin
            e = expq[p].pop_front();
            if (e.bank !== cap_wr[p].bank || e.word !== cap_wr[p].word || e.data !== cap_wr[p].data) begin
              fail($sformatf(
                   "port %0d: write bank %0d word %0d data %h, expected %0d %0d %h",
                   p,
                   cap_wr[p].bank,
                   cap_wr[p].word,
                   cap_wr[p].data,
                   e.bank,
                   e.word,
                   e.data
                   ));
            end
          end
          mem[cap_wr[p].bank][cap_wr[p].word] = cap_wr[p].data;
        end
      end

      // Events
      for (int s = 0; s < 2 * NUM_CHAN; s++) begin
        if (ev_post[s].valid) begin
          int c;
          c = s % NUM_CHAN;
          if (ev_post[s].ev !== event_e'(s)) fail("event in the wrong slot");
          if (ev_post[s].group !== GROUP_W'(model[c].group)) fail("event to the wrong group");
          if (s < NUM_CHAN) detects[c]++;
          else wmarks[c]++;
        end
      end
      if (overflow) overflows++;

      // Ownership requests with a latency. A hand-over is decided a cycle
      // before it shows on cap_own, so it is held against the kill of that
      // cycle.
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (cap_own[c].valid && cap_own[c].op == COP_HAND && kill_prev.valid &&
            kill_prev.groups[cap_own[c].group]) begin
          fail($sformatf("channel %0d hands its ring to group %0d under kill", c, cap_own[c].group));
        end
        if (cap_own[c].valid) begin
          own_item_t it;
          it.due  = cycle + own_latency;
          it.chan = c;
          it.op   = cap_own[c];
          own_q.push_back(it);
        end
      end
      while (own_q.size() > 0 && own_q[0].due <= cycle) begin
        own_item_t it;
        it = own_q.pop_front();
        apply_own(it.chan, it.op);
      end
    end

    kill_prev <= kill;
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_stat[b]       <= '0;
      bank_stat[b].owner <= owner[b];
      bank_stat[b].home  <= home[b];
    end

    // Every bank bound to the channel is back with it (nothing is ticketed here)
    for (int c = 0; c < NUM_CHAN; c++) begin
      automatic bit back = 1'b1;
      for (int b = 0; b < NUM_BANK; b++) begin
        if (home[b] == mk_owner(OWN_CHAN, c) && owner[b] != mk_owner(OWN_CHAN, c)) back = 1'b0;
      end
      chan_home[c] <= back;
    end
  end

  // ===========================================================================
  // Capture trace against the capture outputs one edge earlier
  // ===========================================================================

  cap_wr_t [NUM_SPORT-1:0]             last_wr;
  logic    [NUM_SPORT-1:0][CHAN_W-1:0] last_chan;
  logic                                last_overflow;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_SPORT; p++) begin
        if (cap_trace.wr[p].valid !== last_wr[p].valid) begin
          fail($sformatf(
               "trace: port %0d write valid %b, output had %b",
               p,
               cap_trace.wr[p].valid,
               last_wr[p].valid
               ));
        end else if (last_wr[p].valid &&
                     (cap_trace.wr[p].chan !== last_chan[p] || cap_trace.wr[p].bank !== last_wr[p].bank ||
                      cap_trace.wr[p].word !== last_wr[p].word || cap_trace.wr[p].data !== last_wr[p].data)) begin
          fail($sformatf("trace: port %0d write differs from the capture output", p));
        end
        if (cap_trace.wr[p].valid && !cap_trace.live[cap_trace.wr[p].chan]) begin
          fail($sformatf(
               "trace: port %0d writes for channel %0d, which is not live", p, cap_trace.wr[p].chan
               ));
        end
      end
      if ((|cap_trace.drop) !== last_overflow) begin
        fail("trace: drop bits do not follow the overflow pulse");
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (cap_trace.drop[c] !== '0 && (cap_trace.drop[c] !== model[c].ports || !cap_trace.live[c])) begin
          fail(
              $sformatf(
              "trace: channel %0d drops ports %b, captures %b", c, cap_trace.drop[c], model[c].ports
              ));
        end
      end
    end
    last_wr       <= cap_wr;
    last_chan     <= cap_chan;
    last_overflow <= overflow;
  end

  // ===========================================================================
  // Driver: one call per cycle, in edge order for the model
  // ===========================================================================

  typedef struct {
    bit          write;
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    int          id;
  } bus_op_t;

  int                 search_writes = 0;
  int                 restarts = 0;
  int unsigned        last_restart        [2];
  int unsigned        restart_sample      [2];
  bus_op_t            bus_q               [$];
  bus_op_t            inflight            [$];
  logic        [31:0] rd_result           [int];
  bit                 err_result          [int];
  int                 next_id = 0;
  int                 density             [2];
  int                 other_density = 50;
  bit                 rel_pending         [2];
  int unsigned        rel_value           [2];
  int                 exp_overflow;
  bit                 skew_on;
  bit                 back_pending        [2];
  int                 held_apply_hits = 0;
  int unsigned        back_due            [2];

  function automatic int chan_of(logic [19:0] addr);
    return addr[6];
  endfunction

  // Effect of a bus request taken at this edge, before this edge's sample
  function automatic void model_bus(bus_op_t op);
    int c;
    logic [5:0] off;
    if (!op.write || op.addr[11:8] != 4'h9) return;
    if (op.strobe != 4'hF) return;
    if (op.addr[7:0] == 8'h80) begin
      for (int k = 0; k < 4; k++) gain[k] = op.data[8*k+:6];
      return;
    end
    if (op.addr[7:5] == 3'b101) begin
      c = op.addr[4];
      case (op.addr[3:2])
        2'd0: begin
          det[c].agc_enable = op.data[0];
          det[c].agc_map    = op.data[7:4];
          det[c].agc_step   = op.data[13:8];
          det[c].agc_settle = op.data[31:16];
        end
        2'd1: det[c].agc_hi = op.data[28:0];
        2'd2: det[c].agc_lo = op.data[28:0];
        default: ;
      endcase
      return;
    end
    if (op.addr[7]) return;
    c   = chan_of(op.addr);
    off = op.addr[5:0];
    case (off)
      6'h00: begin
        if (op.data[0] && model[c].mode == dfe_chan_model::M_OFF) begin
          det[c].clear();
          det_start[c] = edge_count + 1;
        end
        if (!op.data[0] && model[c].mode != dfe_chan_model::M_OFF) begin
          det[c].cut(edge_count, NF_LAG, DECISION_LAG);
          while (fire_due[c].size() > 0 && fire_due[c][$] > edge_count - DECISION_LAG + 10) begin
            void'(fire_due[c].pop_back());
          end
          disable_edge[c] = int'(edge_count);
        end
        model[c].enable(op.data[0]);
      end
      6'h04:
      if (model[c].mode == dfe_chan_model::M_OFF) begin
        model[c].ports = op.data[4:0];
        model[c].group = op.data[12:8];
      end
      6'h08:
      if (model[c].mode == dfe_chan_model::M_OFF) begin
        for (int p = 0; p < 5; p++) model[c].banks[p] = op.data[4*p+:4];
      end
      6'h0C:   model[c].pre = op.data[9:0];
      6'h10:   model[c].wmark = op.data[10:0];
      6'h14: begin
        if (op.data[0]) bus_trig[c] = 1;
        // Fires on their way to the channel are dropped, later ones muted
        if (op.data[1] && model[c].mode != dfe_chan_model::M_OFF) begin
          model[c].search_from(op.data[31:16]);
          det[c].mute         = 1;
          det[c].restart_wait = 0;
          fire_due[c].delete();
          search_writes++;
        end
      end
      6'h18: begin
        rel_pending[c] = 1;
        rel_value[c]   = op.data[15:0];
      end
      6'h2C:   if (op.data[9]) model[c].relerr = 0;
      6'h30:
      if (model[c].mode == dfe_chan_model::M_OFF) begin
        det[c].port     = op.data[2:0];
        det[c].enable   = op.data[4];
        det[c].delay    = op.data[12:8];
        det[c].window   = op.data[20:16];
        det[c].nf_shift = op.data[27:24];
      end
      6'h34: begin
        det[c].th_hi = op.data[7:0];
        det[c].th_lo = op.data[15:8];
        det[c].gate  = op.data[23:16];
        det[c].dwell = op.data[31:24];
      end
      default: ;
    endcase
  endfunction

  // Port waveforms for the detector tests
  typedef enum {
    W_RANDOM,
    W_NOISE,
    W_PREAMBLE,
    W_DATA
  } wave_e;

  wave_e wave[5] = '{W_RANDOM, W_RANDOM, W_RANDOM, W_RANDOM, W_RANDOM};
  int    wave_amp[5] = '{0, 0, 0, 0, 0};
  int    wave_phase[5] = '{0, 0, 0, 0, 0};
  int    pre_i[16];
  int    pre_q[16];

  function automatic int clip12(int v);
    if (v > 2047) return 2047;
    if (v < -2048) return -2048;
    return v;
  endfunction

  function automatic int noise(int amp);
    return $urandom_range(2 * amp) - amp;
  endfunction

  function automatic void gen_sample(int p, output logic [11:0] si, output logic [11:0] sq);
    int vi;
    int vq;
    case (wave[p])
      W_NOISE: begin
        vi = noise(wave_amp[p]);
        vq = noise(wave_amp[p]);
      end
      W_PREAMBLE: begin
        vi = pre_i[wave_phase[p]%16] * wave_amp[p] / 1024 + noise(wave_amp[p] / 16 + 1);
        vq = pre_q[wave_phase[p]%16] * wave_amp[p] / 1024 + noise(wave_amp[p] / 16 + 1);
      end
      W_DATA: begin
        vi = noise(wave_amp[p]);
        vq = noise(wave_amp[p]);
      end
      default: begin
        vi = $urandom;
        vq = $urandom;
      end
    endcase
    wave_phase[p]++;
    si = 12'(clip12(vi));
    sq = 12'(clip12(vq));
    if (wave[p] == W_RANDOM) begin
      si = 12'($urandom);
      sq = 12'($urandom);
    end
  endfunction

  // Owner change to channel reaction, seen after each edge. The edge at
  // which bank_stat first shows the new owner of every ring bank is X.
  bit ring_chan_seen  [2];
  bit ring_group_seen [2];
  int owner_edge      [2] = '{-1, -1};
  int hand_edge       [2] = '{-1, -1};
  int return_edge     [2] = '{-1, -1};
  int bind_due        [2] = '{-1, -1};
  bit exact_bind      [2];
  int react_bind      [$];
  int react_detect    [$];
  int react_return    [$];

  function automatic void watch_owners();
    for (int c = 0; c < NUM_CHAN; c++) begin
      bit all_chan;
      bit all_group;
      int lead;
      all_chan  = (model[c].ports != 0);
      all_group = (model[c].ports != 0);
      for (int p = 0; p < NUM_SPORT; p++) begin
        if (!model[c].ports[p]) continue;
        all_chan &= (bank_stat[model[c].banks[p]].owner == mk_owner(OWN_CHAN, c));
        all_group &= (bank_stat[model[c].banks[p]].owner == mk_owner(OWN_GROUP, model[c].group));
      end
      lead = model[c].lead();

      // First capture write after a bind or a return, by its sample's edge
      if (lead >= 0 && cap_wr[lead].valid && cap_chan[lead] == CHAN_W'(c)) begin
        if (owner_edge[c] >= 0) begin
          react_bind.push_back(int'(edge_count) - 1 - owner_edge[c]);
          owner_edge[c] = -1;
        end
        if (return_edge[c] >= 0) begin
          react_return.push_back(int'(edge_count) - 1 - return_edge[c]);
          return_edge[c] = -1;
        end
      end
      if (ev_post[c].valid && hand_edge[c] >= 0) begin
        react_detect.push_back(int'(edge_count) - hand_edge[c]);
        hand_edge[c] = -1;
      end

      if (all_chan && !ring_chan_seen[c]) begin
        if (model[c].mode == dfe_chan_model::M_ARMING) begin
          owner_edge[c] = int'(edge_count);
          if (exact_bind[c]) bind_due[c] = int'(edge_count) + 1;
        end else if (model[c].mode == dfe_chan_model::M_FLOW) begin
          return_edge[c] = int'(edge_count);
        end
      end
      if (all_group && !ring_group_seen[c]) hand_edge[c] = int'(edge_count);
      ring_chan_seen[c]  = all_chan;
      ring_group_seen[c] = all_group;

      // The channel writes from the sample presented at X + 2 after a bind
      if (bind_due[c] == int'(edge_count)) begin
        model[c].bound();
        bind_due[c] = -1;
      end
    end
  endfunction

  task automatic drive_cycle();
    logic [ 4:0] valid;
    logic [31:0] data     [5];
    bit          strobe   [2];
    bit          dropped;
    bit          capturing[2];
    logic [ 4:0] taken;

    watch_owners();

    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rel_pending[c]) begin
        model[c].release_to(rel_value[c]);
        rel_pending[c] = 0;
      end
    end

    // A ring returned under traffic, at the edge at which the channel acts
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (back_pending[c] && back_due[c] == edge_count) begin
        model[c].ring_back();
        back_pending[c] = 0;
      end
    end

    bus_trig  = '{0, 0};
    req.valid = 1'b0;
    if (bus_q.size() > 0 && rsp.ready) begin
      bus_op_t op;
      op         = bus_q.pop_front();
      req.valid  = 1'b1;
      req.write  = op.write;
      req.addr   = op.addr;
      req.wdata  = op.data;
      req.strobe = op.strobe;
      inflight.push_back(op);
      model_bus(op);
    end

    // Software trigger and detector fire at one edge are one trigger
    for (int c = 0; c < NUM_CHAN; c++) begin
      bit fire_now;
      fire_now = 0;
      while (fire_due[c].size() > 0 && fire_due[c][0] <= edge_count) begin
        if (fire_due[c][0] < edge_count) fail("detector fire schedule out of order");
        void'(fire_due[c].pop_front());
        fire_now = 1;
      end
      if (bus_trig[c] || fire_now) model[c].trigger();
    end

    for (int c = 0; c < NUM_CHAN; c++) begin
      strobe[c] = ($urandom_range(99) < density[c]);
    end
    for (int p = 0; p < NUM_SPORT; p++) begin
      if (model[0].ports[p] && model[0].mode != dfe_chan_model::M_OFF) valid[p] = strobe[0];
      else if (model[1].ports[p] && model[1].mode != dfe_chan_model::M_OFF) valid[p] = strobe[1];
      else valid[p] = ($urandom_range(99) < other_density);
      if (skew_on && p != model[0].lead() && model[0].ports[p]) valid[p] = $urandom_range(1);
      gen_sample(p, sample_i[p], sample_q[p]);
      data[p] = {sample_q[p], 4'b0000, sample_i[p], 4'b0000};
    end
    sample_valid = valid;

    // the noise floor holds for samples taken while the channel captures a
    // packet, judged by the state before this sample
    for (int c = 0; c < NUM_CHAN; c++) begin
      capturing[c]    = capture_late[c];
      capture_late[c] = (model[c].mode == dfe_chan_model::M_FLOW);
    end

    for (int c = 0; c < NUM_CHAN; c++) begin
      if (model[c].restart_due(valid)) begin
        det[c].restart_wait = 1;
        restarts++;
        last_restart[c]   = edge_count;
        restart_sample[c] = det[c].samples + 1;
      end
    end

    // A port that both channels name is written by channel 0 while it is live
    taken = '0;
    if (model[0].mode inside {dfe_chan_model::M_ARMED, dfe_chan_model::M_FLOW}) taken = model[0].ports;
    dropped = 0;
    if (model[0].sample(valid, data, '0, expq)) dropped = 1;
    if (model[1].sample(valid, data, taken, expq)) dropped = 1;
    if (dropped) exp_overflow++;

    // Detector samples; a fire acts ten edges later
    for (int c = 0; c < NUM_CHAN; c++) begin
      int p;
      p = det[c].port;
      if (model[c].mode != dfe_chan_model::M_OFF && edge_count >= det_start[c] && p < 5 && valid[p]) begin
        int state_before;
        state_before = det[c].state;
        if (det[c].step(
                int'($signed(
                    sample_i[p]
                )),
                int'($signed(
                    sample_q[p]
                )),
                model[c].mode == dfe_chan_model::M_ARMED,
                capturing[c],
                gain
            )) begin
          fire_due[c].push_back(edge_count + 10);
          fire_edge[c] = int'(edge_count);
        end
        det[c].keep(edge_count);
        if (state_before == 0 && det[c].state == 1) dwell_edge[c] = int'(edge_count);
      end
    end

  endtask

  // One process drives every cycle, so that the per-cycle code exists once.
  // Tests wait on `ticked` and act at posedge + 0.5, before the next drive.
  event ticked;
  bit   driver_hold = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      #0.5;
      edge_count++;
      ->ticked;
      #0.1;
      if (!driver_hold) drive_cycle();
    end
  end

  task automatic tick();
    @ticked;
  endtask

  // Responses, in order
  always @(posedge clk) begin
    if (rst_n && rsp.rvalid) begin
      if (inflight.size() == 0) begin
        fail("response with no request");
      end else begin
        bus_op_t op;
        op = inflight.pop_front();
        rd_result[op.id] = rsp.rdata;
        err_result[op.id] = rsp.err;
      end
    end
  end

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  task automatic bus(bit write, logic [19:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err, input logic [3:0] strobe = 4'hF);
    bus_op_t op;
    op.write  = write;
    op.addr   = addr;
    op.data   = data;
    op.strobe = strobe;
    op.id     = next_id++;
    bus_q.push_back(op);
    while (!rd_result.exists(op.id)) tick();
    rdata = rd_result[op.id];
    err   = err_result[op.id];
    rd_result.delete(op.id);
    err_result.delete(op.id);
  endtask

  task automatic wr(logic [19:0] addr, logic [31:0] data, bit expect_err = 0);
    logic [31:0] rdata;
    bit          err;
    bus(1, addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h: error %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic rd(logic [19:0] addr, output logic [31:0] rdata, input bit expect_err = 0);
    bit err;
    bus(0, addr, 0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %h: error %0d, expected %0d", addr, err, expect_err));
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic quiet(int n);
    int saved[2];
    saved   = density;
    density = '{0, 0};
    ticks(n);
    density = saved;
  endtask

  task automatic setup_chan(int c, logic [4:0] ports, int group, int banks[5], int pre, int wmark);
    logic [31:0] bank_word;
    bank_word = '0;
    for (int p = 0; p < 5; p++) bank_word[4*p+:4] = banks[p];
    wr(CH_BASE[c] + 20'h04, {19'd0, 5'(group), 3'd0, ports});
    wr(CH_BASE[c] + 20'h08, bank_word);
    wr(CH_BASE[c] + 20'h0C, pre);
    wr(CH_BASE[c] + 20'h10, wmark);
  endtask

  // Enable with traffic held off until the ring is bound
  task automatic enable_chan(int c);
    int saved[2];
    saved = density;
    density[c] = 0;
    wr(CH_BASE[c] + 20'h00, 1);
    ticks(8);
    model[c].bound();
    density = saved;
  endtask

  task automatic trigger(int c);
    wr(CH_BASE[c] + 20'h14, 1);
  endtask

  task automatic release_to(int c, int unsigned index);
    wr(CH_BASE[c] + 20'h18, index);
  endtask

  // Ring returned by the group, with traffic held off around it
  task automatic give_back(int c);
    int saved[2];
    saved   = density;
    density = '{0, 0};
    // Detector fires of samples already taken land within ten edges
    ticks(12);
    return_ring(c);
    model[c].ring_back();
    ticks(6);
    density = saved;
  endtask

  // Ring returned with traffic running. The channel registers the bank owners
  // a cycle after they change and applies the return at the next edge, so the
  // model takes it with the sample driven in the drive step after this one.
  task automatic give_back_now(int c);
    return_ring(c);
    back_due[c]     = edge_count + 1;
    back_pending[c] = 1'b1;
  endtask

  // Bus write queued for the next drive step, without waiting for its answer
  function automatic int wr_now(logic [19:0] addr, logic [31:0] data);
    bus_op_t op;
    op.write  = 1'b1;
    op.addr   = addr;
    op.data   = data;
    op.strobe = 4'hF;
    op.id     = next_id++;
    if (bus_q.size() != 0) fail("bus queue not empty for a timed write");
    bus_q.push_back(op);
    return op.id;
  endfunction

  task automatic wait_answer(int id);
    while (!rd_result.exists(id)) tick();
    if (err_result[id]) fail("timed write answered with an error");
    rd_result.delete(id);
    err_result.delete(id);
  endtask

  function automatic int state_code(int c);
    case (model[c].mode)
      dfe_chan_model::M_OFF:    return 0;
      dfe_chan_model::M_ARMING: return 1;
      dfe_chan_model::M_ARMED:  return 2;
      default:                  return model[c].with_group ? 4 : 3;
    endcase
  endfunction

  // Register read-back against the model, with traffic held off
  task automatic check_regs(int c, string where);
    logic [31:0] v;
    int saved[2];
    int saved_other;
    saved         = density;
    saved_other   = other_density;
    density       = '{0, 0};
    other_density = 0;
    ticks(14);
    rd(CH_BASE[c] + 20'h38, v);
    if (v !== det[c].nf)
      fail($sformatf("%s ch%0d DET_NF %0d, expected %0d", where, c, v, det[c].nf));
    rd(CH_BASE[c] + 20'h3C, v);
    if (v[1:0] !== det[c].state || v[15:8] !== det[c].count || v[31:16] !== det[c].fires)
      fail($sformatf(
           "%s ch%0d DET_STAT %h, expected state %0d count %0d fires %0d",
           where,
           c,
           v,
           det[c].state,
           det[c].count,
           det[c].fires
           ));
    for (int k = 0; k < 4; k++) begin
      if (gain_word[k] !== gain[k])
        fail($sformatf("%s gain word %0d is %0d, expected %0d", where, k, gain_word[k], gain[k]));
    end
    rd(CH_BASE[c] + 20'h1C, v);
    if (v[15:0] !== model[c].wr[15:0])
      fail($sformatf("%s ch%0d WRIDX %0d, expected %0d", where, c, v, model[c].wr));
    rd(CH_BASE[c] + 20'h24, v);
    if (v !== model[c].fill)
      fail($sformatf("%s ch%0d FILL %0d, expected %0d", where, c, v, model[c].fill));
    rd(CH_BASE[c] + 20'h28, v);
    if (v !== model[c].drop)
      fail($sformatf("%s ch%0d DROP %0d, expected %0d", where, c, v, model[c].drop));
    rd(CH_BASE[c] + 20'h2C, v);
    if (v[2:0] !== state_code(c))
      fail($sformatf("%s ch%0d STATE %0d, expected %0d", where, c, v[2:0], state_code(c)));
    if (v[4] !== model[c].held)
      fail($sformatf("%s ch%0d HELD %0d, expected %0d", where, c, v[4], model[c].held));
    if (v[6] !== model[c].from_wait)
      fail($sformatf("%s ch%0d FROM %0d, expected %0d", where, c, v[6], model[c].from_wait));
    if (v[9] !== model[c].relerr)
      fail($sformatf("%s ch%0d RELERR %0d, expected %0d", where, c, v[9], model[c].relerr));
    if (v[8] !== (model[c].drop != 0)) fail($sformatf("%s ch%0d OVF %0d", where, c, v[8]));
    if (model[c].mode == dfe_chan_model::M_FLOW) begin
      rd(CH_BASE[c] + 20'h18, v);
      if (v[15:0] !== model[c].base[15:0])
        fail($sformatf("%s ch%0d BASE %0d, expected %0d", where, c, v, model[c].base));
      rd(CH_BASE[c] + 20'h20, v);
      if (v[15:0] !== model[c].trig[15:0])
        fail($sformatf("%s ch%0d TRIGIDX %0d, expected %0d", where, c, v, model[c].trig));
    end
    check_ring(c, where);
    density       = saved;
    other_density = saved_other;
  endtask

  // Held samples in the ring against the model
  task automatic check_ring(int c, string where);
    int unsigned first;
    int n;
    n = model[c].fill;
    first = (model[c].wr - n) & 16'hFFFF;
    for (int p = 0; p < 5; p++) begin
      if (!model[c].ports[p] || model[c].lost_ports[p]) continue;
      for (int k = 0; k < n; k++) begin
        int w;
        w = (first + k) % RING;
        if (!model[c].ring_valid[p][w] || mem[model[c].banks[p]][w] !== model[c].ring[p][w]) begin
          fail($sformatf(
               "%s ch%0d port %0d word %0d holds %h, expected %h",
               where,
               c,
               p,
               w,
               mem[model[c].banks[p]][w],
               model[c].ring[p][w]
               ));
          return;
        end
      end
    end
  endtask

  task automatic final_checks();
    quiet(8);
    for (int p = 0; p < NUM_SPORT; p++) begin
      if (expq[p].size() != 0)
        fail($sformatf("port %0d: %0d expected writes never seen", p, expq[p].size()));
    end
    if (overflows != exp_overflow)
      fail($sformatf("overflow pulses %0d, expected %0d", overflows, exp_overflow));
  endtask

  // With from_flop set, i_rst_n changes just after the clock edge, as the
  // output of a reset synchronizer does, so that the assertions start an
  // attempt at the one edge at which reset is sampled low.
  task automatic do_reset(int n, bit from_flop = 1'b0);
    driver_hold = 1'b1;
    req.valid   = 1'b0;
    bus_q.delete();
    inflight.delete();
    if (from_flop) begin
      @(posedge clk) rst_n <= 1'b0;
      repeat (n) @(posedge clk);
    end else begin
      rst_n = 1'b0;
      ticks(n);
    end
    for (int c = 0; c < 2; c++) begin
      model[c].reset();
      det[c] = new();
      fire_due[c].delete();
      rel_pending[c] = 0;
    end
    gain = '{0, 0, 0, 0};
    foreach (expq[p]) expq[p].delete();
    // Drops of the last two samples before reset never reach the output
    exp_overflow = overflows;
    if (from_flop) rst_n <= 1'b1;
    else rst_n = 1'b1;
    driver_hold = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int banks_a[5] = '{3, 5, 7, 9, 11};
  int banks_b[5] = '{0, 0, 0, 0, 14};

  // Pre-trigger history and exact drops with no release
  task automatic t_history();
    setup_chan(0, 5'b00011, 4, banks_a, 200, 0);
    density = '{100, 0};
    enable_chan(0);
    ticks(3000);
    trigger(0);
    ticks(100);
    check_regs(0, "after trigger");
    if (model[0].trig != 16'(model[0].base + 200)) fail("history is not PRE long");
    ticks(1500);
    check_regs(0, "after overflow");
    if (model[0].drop == 0) fail("no drop seen in the overflow test");
    if (detects[0] != 1) fail($sformatf("%0d DETECT posts, expected 1", detects[0]));
  endtask

  // Release by index under traffic, including bad releases
  task automatic t_release();
    setup_chan(0, 5'b01111, 9, banks_a, 64, 0);
    density = '{60, 0};
    enable_chan(0);
    ticks(500);
    trigger(0);
    ticks(200);
    for (int k = 0; k < 200; k++) begin
      int unsigned step;
      ticks($urandom_range(40));
      step = $urandom_range(50);
      if ($urandom_range(9) == 0) step = 2000;
      release_to(0, (model[0].base + step) & 16'hFFFF);
      if (k % 50 == 0) check_regs(0, "release");
    end
    check_regs(0, "release end");
  endtask

  // Watermark posts as the fill rises through the level
  task automatic t_watermark();
    int expected;
    setup_chan(0, 5'b00001, 2, banks_a, 0, 256);
    density = '{100, 0};
    enable_chan(0);
    ticks(50);
    trigger(0);
    ticks(400);
    if (wmarks[0] != 1) fail($sformatf("%0d WMARK posts, expected 1", wmarks[0]));
    quiet(4);
    release_to(0, (model[0].base + model[0].fill - 10) & 16'hFFFF);
    quiet(8);
    ticks(300);
    if (wmarks[0] != 2) fail($sformatf("%0d WMARK posts, expected 2", wmarks[0]));
    ticks(1000);
    if (wmarks[0] != 2) fail($sformatf("%0d WMARK posts at full, expected 2", wmarks[0]));
    wr(CH_BASE[0] + 20'h10, 0);
    quiet(4);
    release_to(0, model[0].wr);
    ticks(300);
    expected = 2;
    if (wmarks[0] != expected) fail("WMARK posted while disabled");
    check_regs(0, "watermark");
  endtask

  // A trigger held while the group owns the ring is posted when it returns
  task automatic t_held();
    int unsigned held_at;
    setup_chan(0, 5'b00110, 6, banks_a, 100, 0);
    density = '{70, 0};
    enable_chan(0);
    ticks(1200);
    trigger(0);
    ticks(300);
    release_to(0, (model[0].base + 150) & 16'hFFFF);
    ticks(100);
    held_at = model[0].wr;
    trigger(0);
    if (!model[0].held) fail("model did not hold the trigger");
    ticks(50);
    trigger(0);
    ticks(80);
    check_regs(0, "held");
    give_back(0);
    ticks(30);
    check_regs(0, "held posted");
    if (detects[0] != 2) fail($sformatf("%0d DETECT posts, expected 2", detects[0]));
    if (model[0].trig > held_at + 2 || model[0].trig < held_at - 2) fail("held trigger index off");
    ticks(1500);
    give_back(0);
    ticks(500);
    check_regs(0, "back to armed");
    // Held for more than a ring of samples
    trigger(0);
    ticks(20);
    trigger(0);
    for (int k = 0; k < 30; k++) begin
      ticks(60);
      release_to(0, model[0].wr);
    end
    give_back(0);
    check_regs(0, "long hold");
  endtask

  // A trigger one edge before, at and one edge after the edge at which a held
  // trigger is applied on the ring's return, with traffic running
  task automatic t_held_apply();
    int    id;
    int    offset;
    int    wait_edges;
    string where;
    setup_chan(0, 5'b01101, 9, banks_a, 60, 0);
    density = '{100, 0};
    enable_chan(0);
    ticks(1300);
    for (int round = 0; round < 18; round++) begin
      offset = round % 3 - 1;
      density[0] = (round < 6) ? 100 : $urandom_range(20, 95);
      where = $sformatf("held apply round %0d offset %0d", round, offset);

      // Packet on the ring and a second trigger held
      if (model[0].mode == dfe_chan_model::M_ARMED) trigger(0);
      ticks(10);
      if (!model[0].held) trigger(0);
      if (!model[0].held) fail({where, ": no trigger held"});
      wait_edges = 0;
      while (!model[0].with_group && wait_edges < 50) begin
        tick();
        wait_edges++;
      end
      if (!model[0].with_group) fail({where, ": ring not handed over"});
      ticks((round % 6 == 5) ? 1400 : $urandom_range(50, 600));
      release_to(0, (model[0].wr - $urandom_range(0, 80)) & 16'hFFFF);
      ticks(4);

      // Return with a trigger at the chosen edge
      tick();
      if (offset < 0) id = wr_now(CH_BASE[0] + 20'h14, 1);
      give_back_now(0);
      tick();
      if (offset == 0) id = wr_now(CH_BASE[0] + 20'h14, 1);
      tick();
      if (offset > 0) id = wr_now(CH_BASE[0] + 20'h14, 1);
      wait_answer(id);
      if (back_pending[0]) fail({where, ": return not taken by the model"});
      if (model[0].held != (offset >= 0)) fail({where, ": model hold differs from the rule"});
      ticks(20);
      check_regs(0, where);

      // The trigger held in the applying cycle is applied on the next return
      if (model[0].held) begin
        ticks($urandom_range(20, 300));
        give_back(0);
        check_regs(0, {where, ", posted"});
      end

      // Back to ARMED for the next round
      if (model[0].mode == dfe_chan_model::M_FLOW) begin
        wait_edges = 0;
        while (!model[0].with_group && wait_edges < 50) begin
          tick();
          wait_edges++;
        end
        release_to(0, model[0].wr);
        give_back(0);
      end
      if (model[0].mode != dfe_chan_model::M_ARMED) fail({where, ": not back to ARMED"});
      ticks($urandom_range(100, 1200));
    end
    if (held_apply_hits != 6) begin
      fail($sformatf("%0d triggers in a cycle that applies a held one, expected 6", held_apply_hits
           ));
    end
  endtask

  // False detect, real trigger held, abort, re-arm
  task automatic t_abort();
    int d;
    setup_chan(0, 5'b00001, 12, banks_a, 32, 100);
    density = '{80, 0};
    enable_chan(0);
    ticks(400);
    trigger(0);
    ticks(60);
    trigger(0);
    ticks(60);
    density = '{0, 0};
    ticks(4);
    kill.valid  = 1'b1;
    kill.groups = NUM_GROUP'(1) << 12;
    model[0].kill_change(1);
    ticks(5);
    return_ring(0);
    ticks(10);
    d = detects[0];
    if (d != 1) fail($sformatf("%0d DETECT posts before re-arm, expected 1", d));
    rearm_valid  = 1'b1;
    rearm_groups = NUM_GROUP'(1) << 12;
    model[0].rearm();
    model[0].ring_back();
    tick();
    rearm_valid = 1'b0;
    ticks(3);
    kill.valid = 1'b0;
    model[0].kill_change(0);
    ticks(10);
    if (detects[0] != 2) fail($sformatf("%0d DETECT posts after re-arm, expected 2", detects[0]));
    density = '{80, 0};
    ticks(300);
    check_regs(0, "after abort");
    // Abort with no trigger held returns the channel to ARMED
    density = '{0, 0};
    ticks(4);
    kill.valid = 1'b1;
    model[0].kill_change(1);
    ticks(3);
    return_ring(0);
    ticks(6);
    rearm_valid = 1'b1;
    model[0].rearm();
    model[0].ring_back();
    tick();
    rearm_valid = 1'b0;
    kill.valid  = 1'b0;
    model[0].kill_change(0);
    ticks(6);
    density = '{80, 0};
    ticks(1500);
    check_regs(0, "armed after abort");
    // Trigger while the group is being aborted in ARMED is held until the end
    density = '{0, 0};
    kill.valid = 1'b1;
    model[0].kill_change(1);
    ticks(2);
    density = '{80, 0};
    trigger(0);
    ticks(40);
    density = '{0, 0};
    ticks(3);
    kill.valid = 1'b0;
    model[0].kill_change(0);
    ticks(8);
    density = '{80, 0};
    ticks(100);
    check_regs(0, "held over abort");
    // Abort while the hand-over is still pending: no DETECT for the dead group
    give_back(0);
    ticks(50);
    own_latency = 20;
    density     = '{0, 0};
    d           = detects[0];
    trigger(0);
    ticks(3);
    kill.valid = 1'b1;
    model[0].kill_change(1);
    ticks(30);
    return_ring(0);
    ticks(4);
    rearm_valid = 1'b1;
    model[0].rearm();
    model[0].ring_back();
    tick();
    rearm_valid = 1'b0;
    kill.valid  = 1'b0;
    model[0].kill_change(0);
    ticks(8);
    own_latency = 1;
    if (detects[0] != d) fail("DETECT posted for a hand-over cut short by an abort");
    density = '{80, 0};
    ticks(200);
    check_regs(0, "abort in handing");
  endtask

  // Held trigger with the ring coming back two edges before, one edge
  // before and in the first kill cycle. The held trigger must wait for the
  // re-arm and be posted after it.
  task automatic t_abort_return();
    setup_chan(0, 5'b00001, 12, banks_a, 32, 100);
    density = '{80, 0};
    enable_chan(0);
    ticks(400);

    for (int k = -2; k <= 0; k++) begin
      int d;
      int back_edge;

      // Packet group takes the ring, second trigger held
      trigger(0);
      ticks(60);
      trigger(0);
      ticks(60);
      density = '{0, 0};
      ticks(12);
      if (!model[0].held) fail($sformatf("offset %0d: no trigger held", k));
      d = detects[0];

      // The ring is returned after edge back_edge - 1 and the channel sees
      // it back in the cycle up to edge back_edge + 2, two register stages
      // later. The kill is raised after edge back_edge + 1 + k, so k = 0
      // puts the first kill cycle on that cycle. No samples flow here, so
      // the model takes the return at the same point.
      back_edge = edge_count + 4;
      while (edge_count < back_edge + 4) begin
        if (edge_count == back_edge - 1) return_ring(0);
        if (edge_count == back_edge + 1 + k) begin
          kill.valid  = 1'b1;
          kill.groups = NUM_GROUP'(1) << 12;
          model[0].kill_change(1);
        end
        if (edge_count == back_edge + 1) model[0].ring_back();
        tick();
      end
      ticks(10);
      if (detects[0] != d) begin
        fail($sformatf("offset %0d: DETECT posted during the abort", k));
      end

      // The ring is returned, the kill falls and the group is re-armed
      return_ring(0);
      ticks(6);
      kill.valid = 1'b0;
      model[0].kill_change(0);
      rearm_valid  = 1'b1;
      rearm_groups = NUM_GROUP'(1) << 12;
      model[0].rearm();
      model[0].ring_back();
      tick();
      rearm_valid = 1'b0;
      ticks(10);
      if (detects[0] != d + 1) begin
        fail($sformatf("offset %0d: %0d DETECT posts after the re-arm, expected %0d", k,
                       detects[0] - d, 1));
      end
      check_regs(0, $sformatf("abort return, offset %0d", k));

      // Ring home before the next round
      give_back(0);
      if (model[0].mode != dfe_chan_model::M_ARMED) fail($sformatf("offset %0d: not back to ARMED", k));
      density = '{80, 0};
      ticks(300);
    end
  endtask

  // Reset in mid-traffic, then a sample and an access in the first cycle
  task automatic t_reset();
    logic [31:0] v;
    setup_chan(0, 5'b00011, 3, banks_a, 10, 0);
    density = '{100, 0};
    enable_chan(0);
    ticks(700);
    trigger(0);
    ticks(1200);
    check_regs(0, "before reset");
    if (overflows != exp_overflow) fail("overflow pulses before reset");
    ticks(100);
    do_reset(3);
    // First edge out of reset: a sample on every port and a register write
    density = '{0, 0};
    other_density = 100;
    model[0].ports = '0;
    wr(CH_BASE[0] + 20'h0C, 5);
    other_density = 50;
    if (writes_seen == 0) fail("no writes before reset");
    rd(CH_BASE[0] + 20'h0C, v);
    if (v !== 5) fail("first write after reset lost");
    rd(CH_BASE[0] + 20'h2C, v);
    if (v !== 0) fail("status not cleared by reset");
    rd(CH_BASE[0] + 20'h1C, v);
    if (v !== 0) fail("write index not cleared by reset");
    setup_chan(0, 5'b00011, 3, banks_a, 10, 0);
    density = '{100, 0};
    enable_chan(0);
    ticks(300);
    trigger(0);
    ticks(1500);
    check_regs(0, "after reset");
  endtask

  // Two channels at different rates, both dropping
  task automatic t_two();
    setup_chan(0, 5'b01111, 7, banks_a, 300, 512);
    setup_chan(1, 5'b10000, 20, banks_b, 50, 0);
    density = '{100, 5};
    enable_chan(0);
    enable_chan(1);
    ticks(2000);
    trigger(0);
    trigger(1);
    ticks(2000);
    check_regs(0, "two ch0");
    check_regs(1, "two ch1");
    release_to(0, model[0].wr);
    ticks(500);
    check_regs(0, "two ch0 released");
    give_back(0);
    give_back(1);
    ticks(3000);
    check_regs(0, "two ch0 armed");
    check_regs(1, "two ch1 armed");
    // Disable and enable again
    wr(CH_BASE[1] + 20'h00, 0);
    ticks(20);
    for (int b = 0; b < NUM_BANK; b++) begin
      if (home[b] == mk_owner(OWN_CHAN, 1)) fail("UNBIND left a bank bound");
    end
    enable_chan(1);
    ticks(200);
    check_regs(1, "re-enabled");
  endtask

  // Register errors, skew and gain
  task automatic t_regs();
    logic [31:0] v;
    bit          err;
    setup_chan(0, 5'b00011, 1, banks_a, 0, 0);
    enable_chan(0);
    wr(CH_BASE[0] + 20'h04, 32'h1F, 1);
    wr(CH_BASE[0] + 20'h08, 0, 1);
    wr(CH_BASE[0] + 20'h1C, 0, 1);
    wr(CH_BASE[0] + 20'h30, 0, 1);
    rd(20'h2_09AC, v, 1);
    rd(20'h2_09FC, v, 1);
    bus(1, CH_BASE[0] + 20'h0C, 7, v, err, 4'h3);
    if (!err) fail("partial strobe write accepted");
    release_to(0, 5);
    ticks(4);
    rd(CH_BASE[0] + 20'h2C, v);
    if (!v[9]) fail("release in ARMED did not set RELERR");
    wr(CH_BASE[0] + 20'h2C, 32'h200);
    model[0].relerr = 0;
    density = '{100, 0};
    skew_on = 1;
    ticks(100);
    skew_on = 0;
    rd(CH_BASE[0] + 20'h2C, v);
    if (!v[10]) fail("skew not flagged");
    // Gain words
    wr(A_GAIN, 32'h0102_0304);
    ticks(2);
    if (gain_word !== {6'd1, 6'd2, 6'd3, 6'd4}) fail("gain words not driven");
    rd(A_GAIN, v);
    if (v !== 32'h0102_0304) fail("gain read-back");
    check_regs(0, "regs");
  endtask

  int gain_strobes = 0;
  always @(posedge clk) if (rst_n && gain_strobe) gain_strobes++;

  // Detector settings
  task automatic setup_det(int c, int port, int delay, int window, int nf_shift, int th_hi,
                           int th_lo, int gate, int dwell);
    wr(CH_BASE[c] + 20'h30, {
       4'd0, 4'(nf_shift), 3'd0, 5'(window), 3'd0, 5'(delay), 3'd0, 1'b1, 1'b0, 3'(port)});
    wr(CH_BASE[c] + 20'h34, {8'(dwell), 8'(gate), 8'(th_lo), 8'(th_hi)});
  endtask

  // Noise, then a periodic preamble, then data: one detection per packet
  task automatic t_detect();
    setup_chan(0, 5'b00011, 8, banks_a, 100, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    wave[1]     = W_NOISE;
    wave_amp[1] = 40;
    density     = '{100, 0};
    enable_chan(0);
    ticks(1500);
    check_regs(0, "noise");
    if (det[0].fires != 0) fail("detector fired on noise");
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(200);
    wave[0]     = W_DATA;
    wave_amp[0] = 700;
    ticks(400);
    check_regs(0, "packet");
    if (det[0].fires == 0) fail("detector missed the preamble");
    if (detects[0] != 1) fail($sformatf("%0d DETECT posts, expected 1", detects[0]));
    // A second packet while the group owns the ring is held
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    ticks(300);
    release_to(0, model[0].wr);
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 1200;
    ticks(200);
    wave[0] = W_NOISE;
    ticks(200);
    check_regs(0, "second packet");
    give_back(0);
    ticks(100);
    check_regs(0, "second packet posted");
  endtask

  // Random detector shapes and signals against the model
  // The noise floor holds through a long packet at high power, moves again
  // once the ring is back, and a second packet at the same gate is detected
  task automatic t_nf_packet();
    logic [31:0] nf_start;
    logic [31:0] nf_end;
    logic [31:0] nf_after;
    int          detects_before;
    setup_chan(0, 5'b00011, 8, banks_a, 100, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    wave[1]     = W_NOISE;
    wave_amp[1] = 40;
    density     = '{100, 0};
    enable_chan(0);
    ticks(1500);
    check_regs(0, "noise");
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(200);
    if (detects[0] != 1) fail($sformatf("%0d DETECT posts, expected 1", detects[0]));
    wave[0]     = W_DATA;
    wave_amp[0] = 700;
    ticks(20);
    rd(CH_BASE[0] + 20'h38, nf_start);
    release_to(0, model[0].wr);
    ticks(900);
    release_to(0, model[0].wr);
    ticks(900);
    rd(CH_BASE[0] + 20'h38, nf_end);
    check_regs(0, "long packet");
    if (nf_end != nf_start)
      fail($sformatf("noise floor moved from %0d to %0d during the packet", nf_start, nf_end));
    // A louder noise than before the packet, so that the estimate has to
    // move; at the same level it can rest on a fixed point of the update
    wave[0]     = W_NOISE;
    wave_amp[0] = 56;
    give_back(0);
    // A fire on the data is held and applied on the return, which freezes
    // the estimate again until that ring comes back too
    for (int k = 0; k < 4 && model[0].mode == dfe_chan_model::M_FLOW; k++) begin
      ticks(40);
      release_to(0, model[0].wr);
      give_back(0);
    end
    if (model[0].mode != dfe_chan_model::M_ARMED)
      fail("channel not back to ARMED after the packet");
    ticks(600);
    rd(CH_BASE[0] + 20'h38, nf_after);
    check_regs(0, "noise after the packet");
    if (nf_after == nf_end) begin
      fail($sformatf("noise floor did not move again after the ring came back (%0d)", nf_after));
    end
    detects_before = detects[0];
    wave[0]        = W_PREAMBLE;
    wave_amp[0]    = 900;
    ticks(200);
    wave[0] = W_NOISE;
    ticks(100);
    if (detects[0] != detects_before + 1) begin
      fail($sformatf("second packet: %0d DETECT posts, expected 1", detects[0] - detects_before));
    end
    check_regs(0, "second packet");
  endtask

  // Search point at an index, written when no restart is in flight, so
  // that the model can take the restart when the sample is presented
  // A full ring holds WR, so a point ahead can stay unreached for a while.
  task automatic search_point(int c, int unsigned index, bit software = 0);
    for (int k = 0; k < 2000 && (model[c].from_wait || edge_count <= last_restart[c] + 12); k++) begin
      tick();
    end
    if (!model[c].from_wait) wr(CH_BASE[c] + 20'h14, {16'(index), 14'd0, 1'b1, software});
  endtask

  bit search_on = 0;

  task automatic t_det_random();
    int hi[2];
    for (int c = 0; c < 2; c++) hi[c] = $urandom_range(40, 230);
    setup_chan(0, 5'b00101, 5, banks_a, $urandom_range(1023), $urandom_range(1024));
    setup_det(0, 2, $urandom_range(31), $urandom_range(31), $urandom_range(15), hi[0],
              $urandom_range(20, hi[0]), $urandom_range(48), $urandom_range(20));
    setup_chan(1, 5'b11000, 19, banks_b, $urandom_range(1023), 0);
    setup_det(1, 4, $urandom_range(31), $urandom_range(31), $urandom_range(15), hi[1],
              $urandom_range(20, hi[1]), $urandom_range(48), $urandom_range(20));
    wr(CH_BASE[1] + 20'h08, 32'h000E_D000);
    density     = '{$urandom_range(30, 100), $urandom_range(30, 100)};
    own_latency = $urandom_range(1, 3);
    enable_chan(0);
    enable_chan(1);
    for (int k = 0; k < 150; k++) begin
      int c;
      int p;
      c = $urandom_range(1);
      p = (c == 0) ? 2 : 4;
      if (search_on) begin
        if ($urandom_range(3) == 0) begin
          search_point(c, (model[c].wr + $urandom_range(400) - 100) & 16'hFFFF, $urandom_range(1));
        end
      end
      case ($urandom_range(
          7
      ))
        0: begin
          wave[p]     = wave_e'($urandom_range(3));
          wave_amp[p] = $urandom_range(2047);
        end
        1: trigger(c);
        2, 3:
        if (model[c].mode == dfe_chan_model::M_FLOW)
          release_to(c, (model[c].base + $urandom_range(model[c].fill)) & 16'hFFFF);
        4: if (model[c].mode == dfe_chan_model::M_FLOW && model[c].with_group) give_back(c);
        5: check_regs(c, "det random");
        default: ticks($urandom_range(150));
      endcase
    end
    check_regs(0, "det random end");
    check_regs(1, "det random end");
  endtask

  // AGC steps with settle, against the model
  task automatic t_agc();
    setup_chan(0, 5'b00001, 2, banks_a, 0, 0);
    wr(CH_BASE[0] + 20'h30, {4'd0, 4'd3, 3'd0, 5'd16, 3'd0, 5'd8, 8'd0});
    wr(20'h2_09A4, 32'd4_000_000);
    wr(20'h2_09A8, 32'd400_000);
    wr(20'h2_09A0, {16'd40, 2'd0, 6'd5, 4'b0101, 4'd1});
    wr(A_GAIN, 32'h2020_2020);
    wave[0]     = W_DATA;
    wave_amp[0] = 1800;
    density     = '{100, 0};
    enable_chan(0);
    ticks(600);
    check_regs(0, "agc loud");
    if (gain[0] != 0) fail("AGC did not step down to zero");
    wave_amp[0] = 30;
    density     = '{40, 0};
    ticks(1500);
    check_regs(0, "agc quiet");
    wave_amp[0] = 400;
    ticks(800);
    check_regs(0, "agc middle");
    // Manual gain write between AGC decisions. The model decides when a sample
    // is presented and the unit ten edges later, so the write needs a quiet
    // port around it.
    quiet(14);
    wr(A_GAIN, 32'h0A0B_0C0D);
    ticks(20);
    check_regs(0, "agc manual");
    // Channel 1 steps words 1 and 3 at the same time as channel 0
    setup_chan(1, 5'b10000, 9, banks_b, 0, 0);
    wr(CH_BASE[1] + 20'h30, {4'd0, 4'd2, 3'd0, 5'd8, 3'd0, 5'd4, 8'd4});
    wr(20'h2_09B4, 32'd2_000_000);
    wr(20'h2_09B8, 32'd200_000);
    wr(20'h2_09B0, {16'd25, 2'd0, 6'd7, 4'b1010, 4'd1});
    wave[4]     = W_DATA;
    wave_amp[4] = 1500;
    density     = '{60, 70};
    enable_chan(1);
    ticks(800);
    wave_amp[4] = 20;
    wave_amp[0] = 1900;
    ticks(1200);
    check_regs(1, "agc two channels");
    check_regs(0, "agc two channels");
    if (gain_strobes == 0) fail("no gain strobe seen");
  endtask

  // Samples of channel c until the model has dropped `count` of them, then no
  // more strobes on that channel
  task automatic fill_and_drop(int c, longint count);
    density[c] = 100;
    while (model[c].drop < count) tick();
    density[c] = 0;
  endtask

  function automatic void expect_reg(logic [31:0] got, logic [31:0] want, string what);
    if (got !== want) fail($sformatf("%s reads %h, expected %h", what, got, want));
  endfunction

  // DROP and the sticky flags outlive a disable and clear at the next enable
  task automatic t_disable_keep();
    logic [31:0] v;
    setup_chan(0, 5'b00011, 6, banks_a, 0, 0);
    enable_chan(0);
    trigger(0);
    density = '{100, 0};
    skew_on = 1;
    ticks(40);
    skew_on = 0;
    release_to(0, (model[0].wr + 5) & 16'hFFFF);
    fill_and_drop(0, 33);
    check_regs(0, "ring full");
    rd(CH_BASE[0] + 20'h28, v);
    expect_reg(v, 33, "CAP_DROP before disable");
    rd(CH_BASE[0] + 20'h2C, v);
    expect_reg(v, 32'h704, "CAP_STAT before disable");

    // Disabled: indexes read zero, the loss stays readable
    wr(CH_BASE[0] + 20'h00, 0);
    ticks(50);
    rd(CH_BASE[0] + 20'h28, v);
    expect_reg(v, 33, "CAP_DROP while disabled");
    rd(CH_BASE[0] + 20'h2C, v);
    expect_reg(v, 32'h700, "CAP_STAT while disabled");
    rd(CH_BASE[0] + 20'h1C, v);
    expect_reg(v, 0, "CAP_WRIDX while disabled");
    rd(CH_BASE[0] + 20'h18, v);
    expect_reg(v, 0, "CAP_REL while disabled");
    rd(CH_BASE[0] + 20'h20, v);
    expect_reg(v, 0, "CAP_TRIGIDX while disabled");
    rd(CH_BASE[0] + 20'h24, v);
    expect_reg(v, 0, "CAP_FILL while disabled");
    wr(CH_BASE[0] + 20'h2C, 32'h200);
    model[0].relerr = 0;
    ticks(20);
    rd(CH_BASE[0] + 20'h2C, v);
    expect_reg(v, 32'h500, "CAP_STAT after RELERR cleared while disabled");
    rd(CH_BASE[0] + 20'h28, v);
    expect_reg(v, 33, "CAP_DROP after RELERR cleared while disabled");

    // The group lets go of the ring, whose home UNBIND has cleared
    for (int b = 0; b < NUM_BANK; b++) begin
      if (owner[b] == mk_owner(OWN_GROUP, 6)) owner[b] = mk_owner(OWN_FREE, 0);
    end

    // Enable clears the count and the flags
    enable_chan(0);
    rd(CH_BASE[0] + 20'h28, v);
    expect_reg(v, 0, "CAP_DROP after enable");
    rd(CH_BASE[0] + 20'h2C, v);
    expect_reg(v, 32'h002, "CAP_STAT after enable");

    // A second loss, its OVF cleared by a write of 1
    trigger(0);
    fill_and_drop(0, 7);
    check_regs(0, "second loss");
    wr(CH_BASE[0] + 20'h2C, 32'h100);
    ticks(4);
    rd(CH_BASE[0] + 20'h2C, v);
    expect_reg(v, 32'h004, "CAP_STAT after OVF cleared");
    rd(CH_BASE[0] + 20'h28, v);
    expect_reg(v, 7, "CAP_DROP after OVF cleared");
  endtask

  // NF and the detector status outlive a disable and clear at the next enable
  task automatic t_det_keep();
    logic [31:0] nf_kept;
    logic [31:0] stat_kept;
    logic [31:0] v;
    setup_chan(0, 5'b00011, 8, banks_a, 100, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    wave[1]     = W_NOISE;
    wave_amp[1] = 40;
    density     = '{100, 0};
    enable_chan(0);
    ticks(1500);
    check_regs(0, "noise");

    // Preamble bursts between noise, the last one still on air
    for (int k = 0; k < 3; k++) begin
      wave[0]     = W_PREAMBLE;
      wave_amp[0] = 900;
      ticks(200);
      if (k == 2) break;
      wave[0]     = W_NOISE;
      wave_amp[0] = 40;
      ticks(300);
    end
    check_regs(0, "bursts");
    if (det[0].fires < 2) fail($sformatf("%0d fires on three bursts", det[0].fires));
    if (det[0].state != 2) fail("detector not in LATCH on the last burst");
    if (det[0].nf == 0) fail("noise floor still zero");

    // Detector samples drained before the disable
    density = '{0, 0};
    ticks(14);
    rd(CH_BASE[0] + 20'h38, nf_kept);
    rd(CH_BASE[0] + 20'h3C, stat_kept);
    wr(CH_BASE[0] + 20'h00, 0);

    // Disabled with the port still running: nothing moves
    density = '{100, 0};
    ticks(300);
    density = '{0, 0};
    ticks(14);
    rd(CH_BASE[0] + 20'h38, v);
    expect_reg(v, det[0].nf, "DET_NF while disabled");
    expect_reg(v, nf_kept, "DET_NF while disabled against its read before");
    rd(CH_BASE[0] + 20'h3C, v);
    expect_reg(v, {16'(det[0].fires), 8'(det[0].count), 6'd0, 2'(det[0].state)},
               "DET_STAT while disabled");
    expect_reg(v, stat_kept, "DET_STAT while disabled against its read before");

    for (int b = 0; b < NUM_BANK; b++) begin
      if (owner[b] == mk_owner(OWN_GROUP, 8)) owner[b] = mk_owner(OWN_FREE, 0);
    end

    // Enable clears them, then the estimate starts again on noise
    enable_chan(0);
    rd(CH_BASE[0] + 20'h38, v);
    expect_reg(v, 0, "DET_NF after enable");
    rd(CH_BASE[0] + 20'h3C, v);
    expect_reg(v, 0, "DET_STAT after enable");
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    density     = '{100, 0};
    ticks(600);
    check_regs(0, "noise after enable");
    if (det[0].nf == 0) fail("noise floor zero after the enable");
  endtask

  // Disable with the detector port strobing every cycle across it, at set
  // offsets from a fire, from a DWELL entry and in plain noise
  typedef enum {
    CUT_NOISE,
    CUT_DWELL,
    CUT_FIRE
  } cut_kind_e;

  typedef struct {
    cut_kind_e kind;
    int        offset;
  } cut_round_t;

  task automatic t_det_cutoff();
    cut_round_t        rounds    [$];
    int                moves     [4] = '{0, 0, 0, 0};
    logic       [31:0] v;
    logic       [31:0] want_stat;
    int                target;
    int                id;

    rounds.push_back('{CUT_NOISE, 0});
    rounds.push_back('{CUT_NOISE, 0});
    rounds.push_back('{CUT_DWELL, 2});
    rounds.push_back('{CUT_DWELL, 5});
    for (int d = 6; d <= 13; d++) rounds.push_back('{CUT_FIRE, d});
    for (int d = 16; d <= 18; d++) rounds.push_back('{CUT_FIRE, d});

    setup_chan(0, 5'b00011, 8, banks_a, 100, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wave[1]     = W_NOISE;
    wave_amp[1] = 40;

    // Ports of a disabled channel strobe at other_density
    other_density = 100;

    foreach (rounds[r]) begin
      string where;
      where = $sformatf("round %0d (%s %0d)", r, rounds[r].kind.name(), rounds[r].offset);

      // Enable and settle NF on noise
      wave[0]     = W_NOISE;
      wave_amp[0] = 40;
      density     = '{100, 0};
      enable_chan(0);
      ticks(400 + $urandom_range(40));

      // Pick the disable edge
      fire_edge[0]  = -1;
      dwell_edge[0] = -1;
      if (rounds[r].kind == CUT_NOISE) begin
        target = int'(edge_count) + 1;
      end else begin
        wave[0]     = W_PREAMBLE;
        wave_amp[0] = 900;
        for (int t = 0; t < 400; t++) begin
          if (rounds[r].kind == CUT_FIRE && fire_edge[0] >= 0) break;
          if (rounds[r].kind == CUT_DWELL && dwell_edge[0] >= 0) break;
          tick();
        end
        if (rounds[r].kind == CUT_FIRE && fire_edge[0] < 0) begin
          fail($sformatf("%s: no fire on the preamble", where));
          continue;
        end
        if (rounds[r].kind == CUT_DWELL && dwell_edge[0] < 0) begin
          fail($sformatf("%s: no DWELL on the preamble", where));
          continue;
        end
        if (rounds[r].kind == CUT_FIRE) target = fire_edge[0] + rounds[r].offset;
        else target = dwell_edge[0] + DECISION_LAG + rounds[r].offset;
      end
      while (int'(edge_count) < target) tick();
      id = wr_now(CH_BASE[0] + 20'h00, 0);
      wait_answer(id);
      if (disable_edge[0] != target) begin
        fail($sformatf("%s: disable at edge %0d, wanted %0d", where, disable_edge[0], target));
      end
      $display("%s: disable at edge %0d, NF %0d, state %0d count %0d fires %0d", where, target,
               det[0].nf, det[0].state, det[0].count, det[0].fires);
      moves[0] += det[0].nf_moves_early;
      moves[1] += det[0].nf_moves_late;
      moves[2] += det[0].decision_moves_early;
      moves[3] += det[0].decision_moves_late;

      // Read back twice while the port keeps running
      want_stat = {16'(det[0].fires), 8'(det[0].count), 6'd0, 2'(det[0].state)};
      for (int k = 0; k < 2; k++) begin
        ticks(k == 0 ? 20 : 150);
        rd(CH_BASE[0] + 20'h38, v);
        expect_reg(v, det[0].nf, $sformatf("%s DET_NF", where));
        rd(CH_BASE[0] + 20'h3C, v);
        expect_reg(v, want_stat, $sformatf("%s DET_STAT", where));
      end

      // Ring back to free for the next bind
      for (int b = 0; b < NUM_BANK; b++) begin
        if (owner[b] == mk_owner(OWN_GROUP, 8)) owner[b] = mk_owner(OWN_FREE, 0);
      end
    end

    // The rounds must tell a cut one edge off from the documented one
    $display("det_cutoff: NF moves %0d early %0d late, decision moves %0d early %0d late",
             moves[0], moves[1], moves[2], moves[3]);
    foreach (moves[k]) begin
      if (moves[k] < 3) fail($sformatf("%0d rounds tell a shifted cut in check %0d", moves[k], k));
    end
  endtask

  // AGC levels keep bits 28:0 of a write, and the gain steps against them
  task automatic t_agc_level();
    logic [31:0] v;
    for (int c = 0; c < 2; c++) begin
      wr(20'h2_09A4 + 20'h10 * c, 32'h2000_1234);
      wr(20'h2_09A8 + 20'h10 * c, 32'h2000_1234);
      rd(20'h2_09A4 + 20'h10 * c, v);
      expect_reg(v, 32'h0000_1234, $sformatf("AGC_HI%0d", c));
      rd(20'h2_09A8 + 20'h10 * c, v);
      expect_reg(v, 32'h0000_1234, $sformatf("AGC_LO%0d", c));
    end
    setup_chan(0, 5'b00001, 2, banks_a, 0, 0);
    setup_chan(1, 5'b10000, 9, banks_b, 0, 0);
    wr(CH_BASE[0] + 20'h30, {4'd0, 4'd3, 3'd0, 5'd16, 3'd0, 5'd8, 8'd0});
    wr(CH_BASE[1] + 20'h30, {4'd0, 4'd3, 3'd0, 5'd16, 3'd0, 5'd8, 8'd4});
    wr(20'h2_09A0, {16'd20, 2'd0, 6'd3, 4'b0001, 4'd1});
    wr(20'h2_09B0, {16'd20, 2'd0, 6'd3, 4'b0010, 4'd1});
    wr(A_GAIN, 32'h0000_2020);
    wave[0]     = W_DATA;
    wave[4]     = W_DATA;

    // Loud, P far above 0x1234: both step down
    wave_amp[0] = 300;
    wave_amp[4] = 300;
    density     = '{100, 100};
    enable_chan(0);
    enable_chan(1);
    ticks(400);
    check_regs(0, "agc level loud");
    check_regs(1, "agc level loud");
    if (gain_word[0] >= 6'h20 || gain_word[1] >= 6'h20) fail("AGC did not step down above 0x1234");

    // Quiet, P below 0x1234: both step up
    wave_amp[0] = 6;
    wave_amp[4] = 6;
    ticks(1200);
    check_regs(0, "agc level quiet");
    check_regs(1, "agc level quiet");
    if (gain_word[0] != 6'd63 || gain_word[1] != 6'd63) fail("AGC did not step up below 0x1234");
  endtask

  // Reset of one cycle with capture dropping on channel 1 and the detector of
  // channel 0 searching, then an access at the first edge and a new capture
  task automatic t_reset_short();
    logic [31:0] v;
    setup_chan(0, 5'b00011, 3, banks_a, 40, 0);
    setup_chan(1, 5'b10000, 12, banks_b, 20, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wr(20'h2_09A4, 32'd4_000_000);
    wr(20'h2_09A8, 32'd1_000);
    wr(20'h2_09A0, {16'd30, 2'd0, 6'd2, 4'b0001, 4'd1});
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    density     = '{100, 100};
    enable_chan(0);
    enable_chan(1);
    ticks(300);
    trigger(1);
    ticks(1400);
    check_regs(0, "armed before reset");
    check_regs(1, "dropping before reset");
    if (model[1].drop == 0) fail("channel 1 not dropping before reset");
    if (det[0].state != 0 || state_code(0) != 2) fail("channel 0 detector not searching");
    density[0] = $urandom_range(50, 100);
    ticks($urandom_range(1, 64));
    do_reset(1, 1'b1);

    // Access at the first edge out of reset
    density = '{0, 0};
    wr(CH_BASE[0] + 20'h0C, 9);
    rd(CH_BASE[0] + 20'h0C, v);
    expect_reg(v, 9, "CAP_PRE written at the first edge");
    rd(CH_BASE[1] + 20'h2C, v);
    expect_reg(v, 0, "CAP_STAT of channel 1 after reset");
    rd(CH_BASE[1] + 20'h28, v);
    expect_reg(v, 0, "CAP_DROP of channel 1 after reset");

    // Capture again on both channels
    setup_chan(0, 5'b00011, 3, banks_a, 40, 0);
    setup_chan(1, 5'b10000, 12, banks_b, 20, 0);
    density = '{100, 100};
    enable_chan(0);
    enable_chan(1);
    ticks(300);
    trigger(0);
    ticks(1400);
    check_regs(0, "after reset");
    check_regs(1, "after reset");
  endtask

  // Channel enabled with traffic running, its bind taken by the model at the
  // edge at which the channel starts writing
  task automatic enable_exact(int c);
    exact_bind[c] = 1'b1;
    wr(CH_BASE[c] + 20'h00, 1);
    while (model[c].mode == dfe_chan_model::M_ARMING) tick();
    exact_bind[c] = 1'b0;
  endtask

  // A port named by both channels (port 2) is written by channel 0 while it
  // is live; channel 1 loses those writes, and its index steps all the same
  task automatic t_overlap();
    int banks_c[5] = '{2, 4, 6, 8, 10};
    setup_chan(0, 5'b00110, 4, banks_a, 30, 0);
    setup_chan(1, 5'b00101, 7, banks_c, 30, 0);
    density = '{0, 100};
    enable_chan(1);
    ticks(300);
    check_regs(1, "overlap, channel 1 alone");
    if (model[1].lost_ports != '0) fail("channel 1 lost a write with channel 0 disabled");

    // Channel 0 takes the port once it is ARMED, not while it is ARMING
    own_latency = 3;
    enable_exact(0);
    own_latency = 1;
    density = '{70, 60};
    ticks(1500);
    if (model[1].lost_ports != 5'b00100) fail("channel 1 lost no write of the shared port");
    trigger(0);
    trigger(1);
    ticks(600);
    release_to(0, (model[0].base + 300) & 16'hFFFF);
    release_to(1, (model[1].base + 200) & 16'hFFFF);
    ticks(300);
    check_regs(0, "overlap, both triggered");
    check_regs(1, "overlap, both triggered");

    // Channel 1 full: its drop bits cover the shared port
    density = '{40, 100};
    ticks(2000);
    if (model[1].drop == 0) fail("channel 1 did not fill up");
    check_regs(1, "overlap, channel 1 dropping");

    // Disabled under traffic, channel 0 hands the port back at once
    give_back(0);
    ticks(100);
    wr(CH_BASE[0] + 20'h00, 0);
    give_back(1);
    ticks(800);
    check_regs(1, "overlap, channel 0 disabled");
    enable_exact(0);
    ticks(800);
    check_regs(0, "overlap, channel 0 again");
    check_regs(1, "overlap, channel 0 again");
  endtask

  // Delay from a bank owner change to the channel, with a sample every cycle.
  // X is the edge from which bank_stat shows the new owner of every ring bank.
  localparam int OWNER_TO_WRITE = 2;  // after a bind, first sample written
  localparam int OWNER_TO_DETECT = 2;  // hand-over, DETECT posted
  localparam int OWNER_TO_RETURN = 1;  // return, first sample overwritten

  task automatic t_owner_delay();
    int    counts[3];
    string where;
    setup_chan(0, 5'b00011, 5, banks_a, 40, 0);
    for (int round = 0; round < 12; round++) begin
      int unsigned full_rate;
      full_rate = (round < 8);
      density[0] = full_rate ? 100 : $urandom_range(30, 90);
      own_latency = 1 + round % 3;
      where = $sformatf("owner delay round %0d", round);
      react_bind.delete();
      react_detect.delete();
      react_return.delete();

      enable_exact(0);
      ticks($urandom_range(50, 400));
      trigger(0);
      ticks(110000 / density[0] + 400);
      if (model[0].drop == 0) fail({where, ": ring never full"});
      give_back_now(0);
      ticks($urandom_range(20, 200));
      check_regs(0, where);

      if (react_bind.size() != 1 || react_detect.size() != 1 || react_return.size() != 1) begin
        fail($sformatf("%s: %0d binds, %0d detects, %0d returns measured", where, react_bind.size(),
                       react_detect.size(), react_return.size()));
      end else begin
        $display("%s: bind %0d, detect %0d, return %0d edges", where, react_bind[0],
                 react_detect[0], react_return[0]);
        if (react_detect[0] != OWNER_TO_DETECT) fail({where, ": DETECT delay differs"});
        if (full_rate && react_bind[0] != OWNER_TO_WRITE) fail({where, ": bind delay differs"});
        if (full_rate && react_return[0] != OWNER_TO_RETURN) fail({where, ": return delay differs"});
        if (react_bind[0] < OWNER_TO_WRITE || react_return[0] < OWNER_TO_RETURN)
          fail({where, ": channel reacted early"});
        counts[0] += full_rate;
      end

      wr(CH_BASE[0] + 20'h00, 0);
      quiet(10);
    end
    if (counts[0] != 8) fail("too few full-rate rounds measured");
  endtask

  // Search points: a stale held trigger dropped so that the packet behind is
  // posted, a restart out of LATCH on a preamble that runs on, a point
  // already passed, and fires muted until a far point
  task automatic t_search();
    logic [31:0] v;
    int unsigned point;
    int          fires_before;
    int unsigned fire_sample;
    setup_chan(0, 5'b00011, 8, banks_a, 100, 0);
    setup_det(0, 0, 16, 32, 6, 160, 110, 48, 12);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    wave[1]     = W_NOISE;
    wave_amp[1] = 40;
    density     = '{100, 0};
    enable_chan(0);
    ticks(1500);

    // Packet, then a burst inside it that fires and is held
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(200);
    wave[0]     = W_DATA;
    wave_amp[0] = 700;
    ticks(300);
    if (detects[0] != 1) fail($sformatf("%0d DETECT posts for the first packet", detects[0]));
    release_to(0, model[0].wr);
    wave[0] = W_PREAMBLE;
    ticks(120);
    wave[0] = W_DATA;
    ticks(100);
    if (!model[0].held) fail("burst inside the packet not held");
    point = (model[0].wr + 60) & 16'hFFFF;
    search_point(0, point);
    if (model[0].held) fail("held trigger before the search point not dropped");
    ticks(100);
    release_to(0, model[0].wr);
    wave[0] = W_PREAMBLE;
    ticks(200);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    ticks(100);
    if (!model[0].held) fail("packet behind the search point not held");
    check_regs(0, "search, packet behind held");
    give_back(0);
    ticks(30);
    if (detects[0] != 2) fail($sformatf("%0d DETECT posts, expected 2", detects[0]));
    if (dfe_chan_model::index_before(model[0].trig, point)) fail("posted trigger is before the search point");
    check_regs(0, "search, packet behind posted");
    release_to(0, model[0].wr);
    give_back(0);
    ticks(300);

    // A preamble that runs on: the detector stays in LATCH, and a search
    // point inside it fires again
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(150);
    if (detects[0] != 3) fail("long preamble not detected");
    fires_before = det[0].fires;
    search_point(0, (model[0].wr + 40) & 16'hFFFF);
    ticks(150);
    if (det[0].fires != fires_before + 1) fail("no fire after the restart in LATCH");
    if (!model[0].held) fail("fire after the restart not held");
    check_regs(0, "search, restart in LATCH");

    // A point already passed restarts at the next sample, decided from
    // SEARCH, so the preamble fires once on the DWELL-th sample from it.
    // The preamble phase steps every cycle, so the strobes held off by the
    // register check above break its period at the delay. Wait until the
    // delay line and window hold only later samples, because until then the
    // metric dips and can take the detector out of LATCH into a fire of its
    // own.
    ticks(80);
    fires_before = det[0].fires;
    fire_sample  = 0;
    search_point(0, (model[0].wr - 200) & 16'hFFFF);
    for (int k = 0; k < 150; k++) begin
      tick();
      if (fire_sample == 0 && det[0].fires != fires_before) fire_sample = det[0].samples;
    end
    if (det[0].fires != fires_before + 1) begin
      fail($sformatf(
           "%0d fires after a passed search point, expected 1", det[0].fires - fires_before));
    end else if (fire_sample != restart_sample[0] + det[0].dwell - 1) begin
      fail($sformatf(
           "fire after a passed search point on detector sample %0d, expected %0d",
           fire_sample,
           restart_sample[0] + det[0].dwell - 1
           ));
    end
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    ticks(100);
    release_to(0, model[0].wr);
    give_back(0);
    ticks(100);
    release_to(0, model[0].wr);
    give_back(0);
    ticks(300);
    check_regs(0, "search, back to armed");

    // A far point mutes the fires of a preamble until it is reached
    fires_before = detects[0];
    search_point(0, (model[0].wr + 900) & 16'hFFFF);
    ticks(20);
    rd(CH_BASE[0] + 20'h2C, v);
    if (!v[6]) fail("CAP_STAT.FROM not set while the point is ahead");
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(200);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    ticks(200);
    if (detects[0] != fires_before) fail("a muted fire triggered the channel");
    check_regs(0, "search, muted");
    ticks(700);
    wave[0]     = W_PREAMBLE;
    wave_amp[0] = 900;
    ticks(200);
    wave[0]     = W_NOISE;
    wave_amp[0] = 40;
    ticks(100);
    if (detects[0] != fires_before + 1) fail("no detect after the far point was reached");
    check_regs(0, "search, far point reached");
    if (restarts < 4) fail($sformatf("%0d restarts, expected 4", restarts));
  endtask

  // Random mix of triggers, releases, returns and densities
  task automatic t_random();
    setup_chan(0, 5'b00111, 3, banks_a, $urandom_range(1023), $urandom_range(1100));
    setup_chan(1, 5'b11000, 17, banks_b, $urandom_range(1023), $urandom_range(1100));
    wr(CH_BASE[1] + 20'h08, 32'h000E_D000);
    density = '{$urandom_range(100), $urandom_range(100)};
    own_latency = $urandom_range(1, 3);
    enable_chan(0);
    enable_chan(1);
    for (int k = 0; k < 300; k++) begin
      int c;
      c = $urandom_range(1);
      case ($urandom_range(
          9
      ))
        0, 1: trigger(c);
        2, 3, 4:
        if (model[c].mode == dfe_chan_model::M_FLOW)
          release_to(c, (model[c].base + $urandom_range(model[c].fill + 3)) & 16'hFFFF);
        5: if (model[c].mode == dfe_chan_model::M_FLOW && model[c].with_group) give_back(c);
        6: density[c] = $urandom_range(100);
        7: check_regs(c, "random");
        default: ticks($urandom_range(200));
      endcase
    end
    check_regs(0, "random end");
    check_regs(1, "random end");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "history";
    model[0] = new(0);
    model[1] = new(1);
    det[0]   = new();
    det[1]   = new();
    foreach (pre_i[k]) begin
      pre_i[k] = $urandom_range(2047) - 1024;
      pre_q[k] = $urandom_range(2047) - 1024;
    end
    sample_valid = '0;
    sample_i     = '0;
    sample_q     = '0;
    kill         = '0;
    rearm_valid  = 1'b0;
    rearm_groups = '0;
    req          = '0;
    density      = '{0, 0};
    skew_on      = 0;
    rst_n        = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    case (name)
      "history":    t_history();
      "release":    t_release();
      "watermark":  t_watermark();
      "held":       t_held();
      "held_apply": t_held_apply();
      "abort":      t_abort();
      "abort_return": t_abort_return();
      "reset":      t_reset();
      "two":        t_two();
      "regs":       t_regs();
      "random":     t_random();
      "detect":     t_detect();
      "nf_packet":  t_nf_packet();
      "detrandom":  t_det_random();
      "agc":        t_agc();
      "overlap":    t_overlap();
      "owner_delay": t_owner_delay();
      "search":     t_search();
      "disable_keep": t_disable_keep();
      "det_keep":   t_det_keep();
      "det_cutoff": t_det_cutoff();
      "agc_level":  t_agc_level();
      "reset_short": t_reset_short();
      "detsearch": begin
        search_on = 1;
        t_det_random();
        if (search_writes < 10) fail($sformatf("only %0d search points written", search_writes));
        $display("detsearch: %0d search points, %0d restarts", search_writes, restarts);
      end
      default:      fail({"unknown test ", name});
    endcase
    final_checks();

    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", name, errors);
    end
    $display(
        "PASS %s: %0d capture writes, %0d drops, %0d detector fires, %0d gain strobes, %0d cycles",
        name, writes_seen, model[0].drop + model[1].drop, det[0].fires + det[1].fires,
        gain_strobes, cycle);
    $finish;
  end

  // Cycles in which channel 0 applies a held trigger while a new one arrives,
  // counted from the channel so that the held_apply test shows it reached them
  always @(posedge clk) begin
    if (rst_n && dut.g_chan[0].u_chan.held_apply && dut.g_chan[0].u_chan.apply &&
        dut.g_chan[0].u_chan.i_trig) begin
      held_apply_hits++;
    end
  end

endmodule
