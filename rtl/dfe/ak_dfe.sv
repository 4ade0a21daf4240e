// =============================================================================
// ak_dfe.sv : front end, sample capture and registers
// =============================================================================

module ak_dfe
  import ak_pkg::*;
  import ak_dfe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sample ports
    input logic [NUM_SPORT-1:0]            i_sample_valid,
    input logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_i,
    input logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_q,

    // Gain words
    output logic [NUM_GAIN-1:0][GAIN_W-1:0] o_gain_word,
    output logic                            o_gain_strobe,

    // Capture writes and ring ownership
    output cap_wr_t    [NUM_SPORT-1:0]             o_cap_wr,
    output logic       [NUM_SPORT-1:0][CHAN_W-1:0] o_cap_chan,
    output cap_own_t   [ NUM_CHAN-1:0]             o_cap_own,
    input  bank_stat_t [ NUM_BANK-1:0]             i_bank_stat,
    input  logic       [ NUM_CHAN-1:0]             i_chan_home,

    // Scheduler
    output ev_post_t [2*NUM_CHAN-1:0] o_ev_post,
    input  kill_t                     i_kill,
    input  logic                      i_rearm_valid,
    input  logic     [ NUM_GROUP-1:0] i_rearm_groups,

    // Register bus, overflow and the testbench trace
    input  bus_req_t       i_reg_req,
    output bus_rsp_t       o_reg_rsp,
    output logic           o_overflow,
    output capture_trace_t o_cap_trace
);

  // ===========================================================================
  // Sample input registers
  // ===========================================================================

  logic [NUM_SPORT-1:0]            s0_valid_r;
  logic [NUM_SPORT-1:0][ADC_W-1:0] s0_i_r;
  logic [NUM_SPORT-1:0][ADC_W-1:0] s0_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= '0;
    end else begin
      s0_valid_r <= i_sample_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_i_r <= i_sample_i;
    s0_q_r <= i_sample_q;
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================

  chan_cfg_t  [NUM_CHAN-1:0]                           cfg_r;
  chan_stat_t [NUM_CHAN-1:0]                           stat;
  logic       [NUM_GAIN-1:0][  GAIN_W-1:0]             gain_r;
  logic                                                gain_strobe_r;
  det_cfg_t   [NUM_CHAN-1:0]                           det_cfg_r;
  agc_cfg_t   [NUM_CHAN-1:0]                           agc_cfg_r;
  logic       [NUM_CHAN-1:0][ LEVEL_W-1:0]             det_nf;
  det_state_e [NUM_CHAN-1:0]                           det_state;
  logic       [NUM_CHAN-1:0][ DWELL_W-1:0]             det_count;
  logic       [NUM_CHAN-1:0][ FIRES_W-1:0]             det_fires;
  logic       [NUM_CHAN-1:0]                           det_fire;
  logic       [NUM_CHAN-1:0]                           agc_set;
  logic       [NUM_CHAN-1:0][NUM_GAIN-1:0][GAIN_W-1:0] agc_gain;

  // Software trigger and search point pulses, then a release
  logic       [NUM_CHAN-1:0][         1:0]             trig_r;
  logic       [NUM_CHAN-1:0]                           rel_r;
  logic       [   IDX_W-1:0]                           index_r;
  logic       [NUM_CHAN-1:0][         2:0]             stat_clear_r;

  logic                                                rsp_valid_r;
  logic       [    XLEN-1:0]                           rsp_data_r;
  logic                                                rsp_err_r;
  logic                                                ready;
  logic                                                take;
  logic                                                in_block;
  logic                                                is_gain;
  logic                                                is_agc;
  logic                                                agc_sel;
  logic       [         1:0]                           agc_reg;
  logic                                                chan_sel;
  logic       [         5:0]                           offset;

  // One bubble after a release, so the next one sees the new BASE
  assign ready = i_rst_n && !(|rel_r);
  assign take = i_reg_req.valid && ready;
  assign in_block = (i_reg_req.addr[ADDR_W-1:12] == REG_BASE[ADDR_W-1:12]) &&
                    (i_reg_req.addr[11:8] == DFE_BLOCK[11:8]);
  assign is_gain = in_block && (i_reg_req.addr[7:0] == R_GAIN);
  assign is_agc = in_block && (i_reg_req.addr[7:5] == R_AGC_BLOCK) && (i_reg_req.addr[3:2] != 2'd3);
  assign agc_sel = i_reg_req.addr[4];
  assign agc_reg = i_reg_req.addr[3:2];
  assign chan_sel = i_reg_req.addr[CHAN_STRIDE_B];
  assign offset = i_reg_req.addr[5:0];

  // Register read data and error
  logic       [XLEN-1:0] rd_data;
  logic                  rd_err;
  logic                  wr_err;
  chan_cfg_t             cfg_sel;
  chan_stat_t            stat_sel;

  always_comb begin
    cfg_sel  = cfg_r[chan_sel];
    stat_sel = stat[chan_sel];
    rd_data  = '0;
    rd_err   = 1'b0;
    wr_err   = 1'b0;

    if (!in_block) begin
      rd_err = 1'b1;
      wr_err = 1'b1;
    end else if (i_reg_req.addr[7]) begin
      if (is_gain) begin
        for (int k = 0; k < NUM_GAIN; k++) begin
          rd_data[8*k+:GAIN_W] = gain_r[k];
        end
      end else if (is_agc) begin
        case (agc_reg)
          R_AGC_CFG: begin
            rd_data[0]            = agc_cfg_r[agc_sel].enable;
            rd_data[4+:NUM_GAIN]  = agc_cfg_r[agc_sel].map;
            rd_data[8+:GAIN_W]    = agc_cfg_r[agc_sel].step;
            rd_data[16+:SETTLE_W] = agc_cfg_r[agc_sel].settle;
          end
          R_AGC_HI: rd_data[LEVEL_W-1:0] = agc_cfg_r[agc_sel].hi;
          default:  rd_data[LEVEL_W-1:0] = agc_cfg_r[agc_sel].lo;
        endcase
      end else begin
        rd_err = 1'b1;
        wr_err = 1'b1;
      end
    end else begin
      case (offset)
        R_CAP_CTRL:  rd_data[0] = cfg_sel.enable;
        R_CAP_CFG: begin
          rd_data[NUM_SPORT-1:0]          = cfg_sel.ports;
          rd_data[CFG_GROUP_LSB+:GROUP_W] = cfg_sel.group;
          wr_err                          = cfg_sel.enable;
        end
        R_CAP_BANKS: begin
          rd_data[NUM_SPORT*BANK_W-1:0] = cfg_sel.banks;
          wr_err                        = cfg_sel.enable;
        end
        R_CAP_PRE:   rd_data[PRE_W-1:0] = cfg_sel.pre;
        R_CAP_WMARK: rd_data[FILL_W-1:0] = cfg_sel.wmark;
        R_CAP_TRIG:  rd_data = '0;
        R_CAP_REL:   rd_data[IDX_W-1:0] = stat_sel.base;
        R_CAP_WRIDX: begin
          rd_data[IDX_W-1:0] = stat_sel.wr;
          wr_err             = 1'b1;
        end
        R_CAP_TRIGIDX: begin
          rd_data[IDX_W-1:0] = stat_sel.trig;
          wr_err             = 1'b1;
        end
        R_CAP_FILL: begin
          rd_data[FILL_W-1:0] = stat_sel.fill;
          wr_err              = 1'b1;
        end
        R_CAP_DROP: begin
          rd_data = stat_sel.drop;
          wr_err  = 1'b1;
        end
        R_DET_CFG: begin
          rd_data[2:0]           = det_cfg_r[chan_sel].port;
          rd_data[4]             = det_cfg_r[chan_sel].enable;
          rd_data[8+:DET_LEN_W]  = det_cfg_r[chan_sel].delay;
          rd_data[16+:DET_LEN_W] = det_cfg_r[chan_sel].window;
          rd_data[24+:SHIFT_W]   = det_cfg_r[chan_sel].nf_shift;
          wr_err                 = cfg_sel.enable;
        end
        R_DET_THR: begin
          rd_data = {
            det_cfg_r[chan_sel].dwell,
            det_cfg_r[chan_sel].gate,
            det_cfg_r[chan_sel].th_lo,
            det_cfg_r[chan_sel].th_hi
          };
        end
        R_DET_NF: begin
          rd_data[LEVEL_W-1:0] = det_nf[chan_sel];
          wr_err               = 1'b1;
        end
        R_DET_STAT: begin
          rd_data[1:0]         = det_state[chan_sel];
          rd_data[8+:DWELL_W]  = det_count[chan_sel];
          rd_data[16+:FIRES_W] = det_fires[chan_sel];
          wr_err               = 1'b1;
        end
        R_CAP_STAT: begin
          rd_data[2:0]         = stat_sel.state;
          rd_data[STAT_HELD]   = stat_sel.held;
          rd_data[STAT_ABORT]  = stat_sel.abort_wait;
          rd_data[STAT_FROM]   = stat_sel.from_wait;
          rd_data[STAT_OVF]    = stat_sel.ovf;
          rd_data[STAT_RELERR] = stat_sel.relerr;
          rd_data[STAT_SKEW]   = stat_sel.skew;
        end
        default: begin
          rd_err = 1'b1;
          wr_err = 1'b1;
        end
      endcase
    end
  end

  // Register writes and action pulses
  logic do_write;

  // Partial-strobe writes are refused here as well as in ak_cfg
  assign do_write = take && i_reg_req.write && !wr_err && (&i_reg_req.strobe);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r        <= '0;
      det_cfg_r    <= '0;
      agc_cfg_r    <= '0;
      trig_r       <= '0;
      rel_r        <= '0;
      index_r      <= '0;
      stat_clear_r <= '0;
      rsp_valid_r  <= 1'b0;
      rsp_data_r   <= '0;
      rsp_err_r    <= 1'b0;
    end else begin
      trig_r       <= '0;
      rel_r        <= '0;
      stat_clear_r <= '0;

      rsp_valid_r  <= take;
      if (take) begin
        rsp_data_r <= i_reg_req.write ? '0 : (rd_err ? '0 : rd_data);
        rsp_err_r  <= i_reg_req.write ? (wr_err || !(&i_reg_req.strobe)) : rd_err;
      end

      if (do_write && is_agc) begin
        case (agc_reg)
          R_AGC_CFG: begin
            agc_cfg_r[agc_sel].enable <= i_reg_req.wdata[0];
            agc_cfg_r[agc_sel].map    <= i_reg_req.wdata[4+:NUM_GAIN];
            agc_cfg_r[agc_sel].step   <= i_reg_req.wdata[8+:GAIN_W];
            agc_cfg_r[agc_sel].settle <= i_reg_req.wdata[16+:SETTLE_W];
          end
          R_AGC_HI: agc_cfg_r[agc_sel].hi <= i_reg_req.wdata[LEVEL_W-1:0];
          R_AGC_LO: agc_cfg_r[agc_sel].lo <= i_reg_req.wdata[LEVEL_W-1:0];
          default:  ;
        endcase
      end

      if (do_write && !i_reg_req.addr[7]) begin
        case (offset)
          R_CAP_CTRL:  cfg_r[chan_sel].enable <= i_reg_req.wdata[0];
          R_CAP_CFG: begin
            cfg_r[chan_sel].ports <= i_reg_req.wdata[NUM_SPORT-1:0];
            cfg_r[chan_sel].group <= i_reg_req.wdata[CFG_GROUP_LSB+:GROUP_W];
          end
          R_CAP_BANKS: cfg_r[chan_sel].banks <= i_reg_req.wdata[NUM_SPORT*BANK_W-1:0];
          R_CAP_PRE:   cfg_r[chan_sel].pre <= i_reg_req.wdata[PRE_W-1:0];
          R_CAP_WMARK: cfg_r[chan_sel].wmark <= i_reg_req.wdata[FILL_W-1:0];
          R_CAP_TRIG: begin
            trig_r[chan_sel] <= i_reg_req.wdata[TRIG_FROM:TRIG_SW];
            index_r          <= i_reg_req.wdata[TRIG_INDEX_LSB+:IDX_W];
          end
          R_CAP_REL: begin
            rel_r[chan_sel] <= 1'b1;
            index_r         <= i_reg_req.wdata[IDX_W-1:0];
          end
          R_DET_CFG: begin
            det_cfg_r[chan_sel].port     <= i_reg_req.wdata[2:0];
            det_cfg_r[chan_sel].enable   <= i_reg_req.wdata[4];
            det_cfg_r[chan_sel].delay    <= i_reg_req.wdata[8+:DET_LEN_W];
            det_cfg_r[chan_sel].window   <= i_reg_req.wdata[16+:DET_LEN_W];
            det_cfg_r[chan_sel].nf_shift <= i_reg_req.wdata[24+:SHIFT_W];
          end
          R_DET_THR: begin
            det_cfg_r[chan_sel].th_hi <= i_reg_req.wdata[7:0];
            det_cfg_r[chan_sel].th_lo <= i_reg_req.wdata[15:8];
            det_cfg_r[chan_sel].gate  <= i_reg_req.wdata[23:16];
            det_cfg_r[chan_sel].dwell <= i_reg_req.wdata[31:24];
          end
          R_CAP_STAT: begin
            stat_clear_r[chan_sel] <= {
              i_reg_req.wdata[STAT_SKEW], i_reg_req.wdata[STAT_RELERR], i_reg_req.wdata[STAT_OVF]
            };
          end
          default:     ;
        endcase
      end
    end
  end

  // Gain words: AGC steps of channel 0, then channel 1, then a GAIN write
  logic [NUM_GAIN-1:0][GAIN_W-1:0] gain_nxt;

  always_comb begin
    gain_nxt = gain_r;
    for (int k = 0; k < NUM_GAIN; k++) begin
      if (agc_set[0] && agc_cfg_r[0].map[k]) begin
        gain_nxt[k] = agc_gain[0][k];
      end else if (agc_set[1] && agc_cfg_r[1].map[k]) begin
        gain_nxt[k] = agc_gain[1][k];
      end else if (do_write && is_gain) begin
        gain_nxt[k] = i_reg_req.wdata[8*k+:GAIN_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r        <= '0;
      gain_strobe_r <= 1'b0;
    end else begin
      gain_r        <= gain_nxt;
      gain_strobe_r <= (gain_nxt != gain_r);
    end
  end

  // Outputs are gated with the reset input so that they are idle in the cycle
  // in which reset is first sampled, before the registers have cleared.
  assign o_reg_rsp = '{
          ready: ready,
          rvalid: rsp_valid_r && i_rst_n,
          rdata: rsp_data_r,
          err: rsp_err_r
      };
  assign o_gain_word = i_rst_n ? gain_r : '0;
  assign o_gain_strobe = gain_strobe_r && i_rst_n;

  // ===========================================================================
  // Capture channels
  // ===========================================================================

  logic     [NUM_CHAN-1:0]              accept;
  logic     [NUM_CHAN-1:0][WORD_AW-1:0] word;
  logic     [NUM_CHAN-1:0]              detect;
  logic     [NUM_CHAN-1:0]              wmark;
  logic     [NUM_CHAN-1:0]              drop;
  logic     [NUM_CHAN-1:0]              restart;
  cap_own_t [NUM_CHAN-1:0]              own;

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    ak_dfe_chan #(
        .CHAN(c)
    ) u_chan (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (cfg_r[c]),
        .i_trig        (trig_r[c][TRIG_SW] || det_fire[c]),
        .i_from_valid  (trig_r[c][TRIG_FROM]),
        .i_rel_valid   (rel_r[c]),
        .i_index       (index_r),
        .i_stat_clear  (stat_clear_r[c]),
        .i_port_valid  (s0_valid_r),
        .i_bank_stat   (i_bank_stat),
        .i_chan_home   (i_chan_home[c]),
        .i_kill        (i_kill),
        .i_rearm_valid (i_rearm_valid),
        .i_rearm_groups(i_rearm_groups),
        .o_accept      (accept[c]),
        .o_word        (word[c]),
        .o_own         (own[c]),
        .o_detect      (detect[c]),
        .o_wmark       (wmark[c]),
        .o_drop        (drop[c]),
        .o_restart     (restart[c]),
        .o_stat        (stat[c])
    );
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_det
    ak_dfe_det u_det (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_run       (stat[c].state != CH_DISABLED),
        .i_start     ((stat[c].state == CH_DISABLED) && cfg_r[c].enable),
        .i_armed     (stat[c].state == CH_ARMED),
        .i_capture   ((stat[c].state == CH_HANDING) || (stat[c].state == CH_TRIGGERED)),
        .i_cfg       (det_cfg_r[c]),
        .i_agc       (agc_cfg_r[c]),
        .i_gain      (gain_r),
        .i_port_valid(s0_valid_r),
        .i_sample_i  (s0_i_r),
        .i_sample_q  (s0_q_r),
        .i_mute      (trig_r[c][TRIG_FROM]),
        .i_restart   (restart[c]),
        .o_fire      (det_fire[c]),
        .o_agc_set   (agc_set[c]),
        .o_agc_gain  (agc_gain[c]),
        .o_nf        (det_nf[c]),
        .o_state     (det_state[c]),
        .o_count     (det_count[c]),
        .o_fires     (det_fires[c])
    );
  end

  // ===========================================================================
  // Capture writes, one per port
  // ===========================================================================

  // Channel 0 keeps a port that both channels name while it is live
  cap_wr_t [NUM_SPORT-1:0]             cap_wr_r;
  logic    [NUM_SPORT-1:0][CHAN_W-1:0] cap_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_wr_r   <= '0;
      cap_chan_r <= '0;
    end else begin
      for (int p = 0; p < NUM_SPORT; p++) begin
        cap_wr_r[p].data <= {s0_q_r[p], 4'b0000, s0_i_r[p], 4'b0000};
        if (cfg_r[0].ports[p] && cfg_r[0].enable && chan_live(stat[0].state)) begin
          cap_wr_r[p].valid <= accept[0];
          cap_wr_r[p].bank  <= cfg_r[0].banks[p];
          cap_wr_r[p].word  <= word[0];
          cap_chan_r[p]     <= CHAN_W'(0);
        end else begin
          cap_wr_r[p].valid <= accept[1] && cfg_r[1].ports[p];
          cap_wr_r[p].bank  <= cfg_r[1].banks[p];
          cap_wr_r[p].word  <= word[1];
          cap_chan_r[p]     <= CHAN_W'(1);
        end
      end
    end
  end

  always_comb begin
    o_cap_wr = cap_wr_r;
    for (int p = 0; p < NUM_SPORT; p++) begin
      o_cap_wr[p].valid = cap_wr_r[p].valid && i_rst_n;
    end
  end

  assign o_cap_chan = cap_chan_r;

  // ===========================================================================
  // Capture trace
  // ===========================================================================

  // Aligned with the bank write in ak_mem, two edges after the sample stage
  logic           [NUM_CHAN-1:0][NUM_SPORT-1:0] trace_drop_r;
  logic           [NUM_CHAN-1:0]                trace_live_r;
  capture_trace_t                               trace_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_drop_r <= '0;
      trace_live_r <= '0;
      trace_r      <= '0;
    end else begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        trace_drop_r[c] <= drop[c] ? cfg_r[c].ports : '0;
        trace_live_r[c] <= cfg_r[c].enable && chan_live(stat[c].state);
      end
      for (int p = 0; p < NUM_SPORT; p++) begin
        trace_r.wr[p] <= '{
            valid: cap_wr_r[p].valid,
            chan: cap_chan_r[p],
            bank: cap_wr_r[p].bank,
            word: cap_wr_r[p].word,
            data: cap_wr_r[p].data
        };
      end
      trace_r.drop <= trace_drop_r;
      trace_r.live <= trace_live_r;
    end
  end

  always_comb begin
    o_cap_trace = trace_r;
    for (int p = 0; p < NUM_SPORT; p++) begin
      o_cap_trace.wr[p].valid = trace_r.wr[p].valid && i_rst_n;
    end
    o_cap_trace.drop = i_rst_n ? trace_r.drop : '0;
    o_cap_trace.live = i_rst_n ? trace_r.live : '0;
  end

  // ===========================================================================
  // Events and overflow
  // ===========================================================================

  logic overflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
    end else begin
      overflow_r <= |drop;
    end
  end

  assign o_overflow = overflow_r && i_rst_n;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      o_ev_post[c] = '{
          valid: detect[c] && i_rst_n,
          group: cfg_r[c].group,
          ev: event_e'(EV_W'(EV_DETECT0) + EV_W'(c))
      };
      o_ev_post[NUM_CHAN+c] = '{
          valid: wmark[c] && i_rst_n,
          group: cfg_r[c].group,
          ev: event_e'(EV_W'(EV_WMARK0) + EV_W'(c))
      };
      o_cap_own[c] = own[c];
      o_cap_own[c].valid = own[c].valid && i_rst_n;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks across a cycle are held off at the first edge after a one-cycle
  // reset, where $past still gives the cycle before it. A |=> samples i_rst_n
  // in its antecedent, because its attempt at the one reset edge is not
  // disabled when the reset rises right after that edge.
  logic past_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_ok_r <= 1'b0;
    end else begin
      past_ok_r <= 1'b1;
    end
  end

  // Register bus: one response per taken request, in the next cycle
  a_rsp_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && take) |=> o_reg_rsp.rvalid);
  a_rsp_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !take) |=> !o_reg_rsp.rvalid);
  a_not_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_rsp.ready);

  // A capture write leaves only for a sample taken by its channel
  for (genvar p = 0; p < NUM_SPORT; p++) begin : g_port_chk
    a_wr_has_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (past_ok_r && o_cap_wr[p].valid) |-> $past(
        |accept
    ));

    // A port that both channels name goes to channel 0 while it is live
    a_shared_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && cfg_r[0].ports[p] && cfg_r[0].enable && chan_live(
        stat[0].state
    )) |=> (o_cap_chan[p] == CHAN_W'(0)));
  end

  // Gain strobe only on a change
  a_gain_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (past_ok_r && o_gain_strobe) |-> (o_gain_word != $past(
      o_gain_word
  )));
`endif

endmodule
