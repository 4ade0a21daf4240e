// =============================================================================
// ak_vit_ctl.sv : Viterbi job checks, streams, restore and save
// =============================================================================

module ak_vit_ctl
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue side
    input  logic i_pick_valid,
    input  job_t i_pick_job,
    output logic o_start,
    input  logic i_job_valid,
    input  job_t i_job,
    input  logic i_job_ready,
    output logic o_bypass,
    input  logic i_queue_empty_nxt,
    input  logic i_queue_has_group,

    // Streams
    output strm_req_t [NUM_VPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_VPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_VPORT-1:0] o_strm_ctl,

    // Completion, kill and status
    output logic  o_cpl_valid,
    output cpl_t  o_cpl,
    input  logic  i_cpl_ready,
    input  kill_t i_kill,
    output logic  o_kill_ack,
    output logic  o_idle,

    // Branch metrics
    output logic               o_bm_init,
    output logic [  LEN_W-1:0] o_len,
    output logic [COUNT_W-1:0] o_in_count,
    output logic [PAT_LEN-1:0] o_keep0,
    output logic [PAT_LEN-1:0] o_keep1,
    output logic [PHASE_W-1:0] o_period_m1,
    output logic [PHASE_W-1:0] o_phase,
    output logic               o_run,
    output logic               o_trace_run,
    input  logic               i_bm_valid,
    input  logic               i_runout,
    input  logic [PHASE_W-1:0] i_phase_end,

    // Decoder
    output logic                 o_cfg_load,
    output logic [    GEN_W-1:0] o_g0,
    output logic [    GEN_W-1:0] o_g1,
    output logic                 o_acs_init,
    output logic                 o_equal,
    output logic                 o_pm_load,
    output logic [          2:0] o_pm_beat,
    output logic                 o_acs_step,
    input  logic                 i_acs_hold,
    input  logic [PM_FLAT_W-1:0] i_pm,

    // Traceback
    output logic                             o_tr_init,
    output logic [ UNDEC_W-1:0]              o_undec,
    output logic [   REL_W-1:0]              o_end,
    output logic                             o_last,
    output logic                             o_trunc,
    output logic [ COUNT_W-1:0]              o_out_words,
    output logic [         1:0]              o_carry_bytes,
    output logic                             o_restore_done,
    output logic                             o_out_enable,
    output logic                             o_rs_valid,
    output logic [ SBEAT_W-1:0]              o_rs_beat,
    output logic [  BEAT_W-1:0]              o_rs_data,
    input  logic                             i_rs_stall,
    output logic                             o_save_start,
    output logic [ SBEAT_W-1:0]              o_save_beat,
    output logic                             o_save_take,
    input  logic [  BEAT_W-1:0]              i_save_data,
    input  logic                             i_wr_valid,
    input  logic [NUM_LANE-1:0]              i_wr_mask,
    input  logic [NUM_LANE-1:0][CWORD_W-1:0] i_wr_data,
    output logic                             o_wr_ready,
    input  logic                             i_done,
    input  logic [   REL_W-1:0]              i_nout,
    input  logic [ STATE_W-1:0]              i_end_state,
    input  logic [ UNDEC_W-1:0]              i_undec_end
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_CHECK   = 3'd1,
    ST_RESTORE = 3'd2,
    ST_RCHECK  = 3'd3,
    ST_DECODE  = 3'd4,
    ST_SAVE    = 3'd5,
    ST_END     = 3'd6,
    ST_CPL     = 3'd7
  } state_e;

  function automatic sdesc_t out_desc(input sdesc_t issued, input logic dir,
                                      input logic [WORD_AW-1:0] base,
                                      input logic [COUNT_W-1:0] count);
    sdesc_t desc;
    desc       = issued;
    desc.dir   = dir;
    desc.mode  = AM_LINEAR;
    desc.step  = '0;
    desc.base  = base;
    desc.count = count;
    return desc;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                      state_r;
  job_t                        job_r;
  vit_cfg_t                    cfg;
  cpl_status_e                 status_r;
  strm_ctl_t   [NUM_VPORT-1:0] ctl_r;
  logic                        cpl_valid_r;
  cpl_t                        cpl_r;
  logic                        idle_r;
  logic                        kill_ack_r;
  logic        [  SBEAT_W-1:0] sbeat_r;
  logic                        restoring_r;
  logic                        restore_done_r;
  logic                        out_enable_r;
  logic                        out_landed_r;
  logic                        save_sent_r;
  logic                        save_armed_r;
  logic        [  COUNT_W-1:0] out_words_r;
  logic        [  UNDEC_W-1:0] undec_r;
  logic        [  PHASE_W-1:0] phase_in_r;
  logic        [     XLEN-1:0] tau_start_r;
  logic                        header_ok_r;
  logic        [          2:0] rwait_r;
  logic                        hdr_pass_r;
  logic                        hdr_sent_r;
  logic                        hdr_done_r;
  logic        [   BEAT_W-1:0] hdr_beat_r;

  logic        [     XLEN-1:0] tau_end;

  assign cfg     = vit_cfg(job_r.param[2:0]);
  assign tau_end = tau_start_r + XLEN'(cfg.len);

  // ===========================================================================
  // Stop conditions
  // ===========================================================================

  logic active;
  logic fault;
  logic killed;
  logic stop;

  assign active = (state_r == ST_CHECK) || (state_r == ST_RESTORE) || (state_r == ST_RCHECK)
               || (state_r == ST_DECODE) || (state_r == ST_SAVE);

  always_comb begin
    fault = 1'b0;
    for (int p = 0; p < NUM_VPORT; p++) begin
      if (job_r.desc_valid[p] && i_strm_rsp[p].fault) begin
        fault = 1'b1;
      end
    end
  end

  assign killed = i_kill.valid && i_kill.groups[job_r.group];
  assign stop   = active && (killed || fault);

  // ===========================================================================
  // Configuration checks
  // ===========================================================================

  logic               check_bad;
  logic [COUNT_W-1:0] first_words;
  logic               rcheck_bad;
  logic [COUNT_W-1:0] cont_words;
  logic [        1:0] carry_bytes;

  ak_vit_check u_check (
      .i_job        (job_r),
      .i_undec      (undec_r),
      .i_tau_start  (tau_start_r[4:0]),
      .i_header_ok  (header_ok_r),
      .o_check_bad  (check_bad),
      .o_first_words(first_words),
      .o_rcheck_bad (rcheck_bad),
      .o_cont_words (cont_words),
      .o_carry_bytes(carry_bytes)
  );

  // Restored header
  logic [CWORD_W-1:0] header;

  logic [   XLEN-1:0] tau_head;
  logic [UNDEC_W-1:0] undec_want;

  assign header   = i_strm_rsp[VPORT_OUT].rd_data[0];
  assign tau_head = i_strm_rsp[VPORT_OUT].rd_data[1];

  // A save keeps every step below 104, and 88 to 103 steps after that
  logic [3:0] undec_extra;

  assign undec_extra = tau_head[3:0] - 4'(MAX_UNDEC - PASS_STEPS + 1);
  assign undec_want  = (tau_head <= MAX_UNDEC) ? tau_head[UNDEC_W-1:0]
                     : UNDEC_W'(MAX_UNDEC - PASS_STEPS + 1) + UNDEC_W'(undec_extra);

  // Reserved header bits are not checked
  logic unused_header;
  assign unused_header = ^{header[15:11], header[7], tau_end[31:16]};

  // Restored metrics
  logic spread_bad;

  ak_vit_spread u_spread (
      .i_clk(i_clk),
      .i_pm (i_pm),
      .o_bad(spread_bad)
  );

  // ===========================================================================
  // Restore and save beats
  // ===========================================================================

  logic rd_take;
  logic rd_open;

  assign rd_open = (state_r == ST_RESTORE) || (state_r == ST_DECODE && restoring_r && !i_rs_stall);
  assign rd_take = rd_open && !stop && i_strm_rsp[VPORT_OUT].rd_valid;

  // The datapath sees restore and save beats without the stop term, so the
  // kill input stays off the metric and survivor memory paths. A beat seen
  // there but not taken belongs to a job that is ending and is never used.
  logic rd_seen;
  assign rd_seen = rd_open && i_strm_rsp[VPORT_OUT].rd_valid;

  logic [       7:0][BEAT_W-1:0] pm_beats;
  logic [BEAT_W-1:0]             save_data;

  assign pm_beats = {(8 * BEAT_W - PM_FLAT_W)'(0), i_pm};
  logic save_valid;
  logic save_take;

  always_comb begin
    save_data = i_save_data;
    if (hdr_pass_r) begin
      save_data = hdr_beat_r;
    end else if (sbeat_r == SBEAT_W'(SB_HEADER)) begin
      save_data = '0;
      save_data[2*CWORD_W+:CWORD_W] = i_save_data[2*CWORD_W+:CWORD_W];
      save_data[6:0] = i_undec_end;
      save_data[10:8] = i_phase_end;
      save_data[63:32] = tau_end;
    end else if (sbeat_r >= SBEAT_W'(SB_PM) && sbeat_r < SBEAT_W'(SB_SLOTS)) begin
      save_data = pm_beats[3'(sbeat_r-SBEAT_W'(SB_PM))];
    end
  end

  assign save_valid = (state_r == ST_SAVE) && save_armed_r && !stop
                   && (hdr_pass_r ? (hdr_sent_r && !hdr_done_r) : (sbeat_r < SBEAT_W'(STATE_BEATS)));
  assign save_take = save_valid && i_strm_rsp[VPORT_OUT].wr_ready;

  logic save_seen;
  assign save_seen = (state_r == ST_SAVE) && save_armed_r && !hdr_pass_r
                  && (sbeat_r < SBEAT_W'(STATE_BEATS)) && i_strm_rsp[VPORT_OUT].wr_ready;

  // ===========================================================================
  // Start
  // ===========================================================================

  logic start_queued;
  logic start_fast;
  job_t start_job;

  assign start_fast   = (state_r == ST_IDLE) && i_job_valid && i_job_ready && i_job.fast
                     && !(i_kill.valid && i_kill.groups[i_job.group]);
  assign start_queued = (state_r == ST_IDLE) && i_pick_valid && !start_fast;
  assign start_job = start_fast ? i_job : i_pick_job;
  assign o_start = start_queued;
  assign o_bypass = start_fast;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  state_e                      state_nxt;
  job_t                        job_nxt;
  cpl_status_e                 status_nxt;
  strm_ctl_t   [NUM_VPORT-1:0] ctl_nxt;
  logic                        dec_init;
  logic                        run;

  assign run = (state_r == ST_DECODE) && !stop && !i_runout;

  always_comb begin
    state_nxt  = state_r;
    job_nxt    = job_r;
    status_nxt = status_r;
    dec_init   = 1'b0;
    for (int p = 0; p < NUM_VPORT; p++) begin
      ctl_nxt[p]      = '0;
      ctl_nxt[p].desc = job_r.desc[p];
    end

    case (state_r)
      ST_IDLE: begin
        if (start_fast || start_queued) begin
          job_nxt    = start_job;
          status_nxt = CST_DONE;
          state_nxt  = ST_CHECK;
          for (int p = 0; p < NUM_VPORT; p++) begin
            ctl_nxt[p].desc = start_job.desc[p];
            ctl_nxt[p].load = start_job.desc_valid[p] && !start_job.fast;
          end
        end
      end

      ST_CHECK: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (check_bad) begin
          state_nxt  = ST_END;
          status_nxt = CST_ERROR;
        end else if (cfg.cont) begin
          state_nxt = ST_RESTORE;
          ctl_nxt[VPORT_OUT].load = 1'b1;
          ctl_nxt[VPORT_OUT].desc =
              out_desc(job_r.desc[VPORT_OUT], DIR_READ, cfg.state_off, COUNT_W'(STATE_WORDS));
        end else begin
          state_nxt = ST_DECODE;
          dec_init  = 1'b1;
          if (first_words != '0) begin
            ctl_nxt[VPORT_OUT].load = 1'b1;
            ctl_nxt[VPORT_OUT].desc =
                out_desc(job_r.desc[VPORT_OUT], DIR_WRITE, job_r.desc[VPORT_OUT].base, first_words);
          end
        end
      end

      ST_RESTORE: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (rd_take && sbeat_r == SBEAT_W'(SB_SLOTS - 1)) begin
          state_nxt = ST_RCHECK;
        end
      end

      ST_RCHECK: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (rcheck_bad) begin
          state_nxt  = ST_END;
          status_nxt = CST_ERROR;
        end else begin
          state_nxt = ST_DECODE;
          dec_init  = 1'b1;
        end
      end

      ST_DECODE: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (i_runout) begin
          state_nxt  = ST_END;
          status_nxt = CST_ERROR;
        end else if (cfg.cont && rwait_r == 3'(SPREAD_LAT) && spread_bad) begin
          state_nxt  = ST_END;
          status_nxt = CST_ERROR;
        end else if (restoring_r && rd_take && sbeat_r == SBEAT_W'(STATE_BEATS - 1)
                     && out_words_r != '0) begin
          ctl_nxt[VPORT_OUT].load = 1'b1;
          ctl_nxt[VPORT_OUT].desc =
              out_desc(job_r.desc[VPORT_OUT], DIR_WRITE, job_r.desc[VPORT_OUT].base, out_words_r);
        end else if (restore_done_r && i_done && (out_words_r == '0 || out_landed_r)) begin
          if (cfg.last) begin
            state_nxt = ST_END;
          end else begin
            state_nxt = ST_SAVE;
            ctl_nxt[VPORT_OUT].load = 1'b1;
            ctl_nxt[VPORT_OUT].desc =
                out_desc(job_r.desc[VPORT_OUT], DIR_WRITE, cfg.state_off, COUNT_W'(STATE_WORDS));
          end
        end
      end

      ST_SAVE: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (hdr_pass_r) begin
          if (hdr_done_r && i_strm_rsp[VPORT_OUT].wr_last) begin
            state_nxt = ST_END;
          end
        end else if (sbeat_r == SBEAT_W'(STATE_BEATS) && i_strm_rsp[VPORT_OUT].wr_last) begin
          ctl_nxt[VPORT_OUT].load = 1'b1;
          ctl_nxt[VPORT_OUT].desc =
              out_desc(job_r.desc[VPORT_OUT], DIR_WRITE, cfg.state_off, COUNT_W'(NUM_LANE));
        end
      end

      ST_END: begin
        state_nxt = ST_CPL;
        for (int p = 0; p < NUM_VPORT; p++) begin
          ctl_nxt[p].drop = job_r.desc_valid[p];
        end
      end

      ST_CPL: begin
        if (i_cpl_ready) begin
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  // Completion record
  cpl_t cpl_nxt;

  always_comb begin
    cpl_nxt        = '0;
    cpl_nxt.unit   = UNIT_VIT;
    cpl_nxt.ctx    = job_r.ctx;
    cpl_nxt.group  = job_r.group;
    cpl_nxt.epoch  = job_r.epoch;
    cpl_nxt.slot   = job_r.slot;
    cpl_nxt.status = status_r;
    if (status_r == CST_DONE) begin
      cpl_nxt.result[0]        = XLEN'(i_nout);
      cpl_nxt.result[1][5:0]   = i_end_state;
      cpl_nxt.result[1][15:6]  = cfg.last ? '0 : out_words_r[9:0];
      cpl_nxt.result[1][31:16] = tau_end[15:0];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic running_nxt;
  assign running_nxt = (state_nxt != ST_IDLE) && (state_nxt != ST_CPL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      job_r          <= '0;
      status_r       <= CST_DONE;
      ctl_r          <= '0;
      cpl_valid_r    <= 1'b0;
      cpl_r          <= '0;
      idle_r         <= 1'b0;
      kill_ack_r     <= 1'b0;
      sbeat_r        <= '0;
      restoring_r    <= 1'b0;
      restore_done_r <= 1'b0;
      out_enable_r   <= 1'b0;
      out_landed_r   <= 1'b0;
      save_sent_r    <= 1'b0;
      save_armed_r   <= 1'b0;
      out_words_r    <= '0;
      undec_r        <= '0;
      phase_in_r     <= '0;
      tau_start_r    <= '0;
      header_ok_r    <= 1'b0;
      rwait_r        <= '0;
      hdr_pass_r     <= 1'b0;
      hdr_sent_r     <= 1'b0;
      hdr_done_r     <= 1'b0;
      hdr_beat_r     <= '0;
    end else begin
      state_r  <= state_nxt;
      job_r    <= job_nxt;
      status_r <= status_nxt;
      ctl_r    <= ctl_nxt;

      case (state_r)
        ST_IDLE: begin
          sbeat_r        <= '0;
          restoring_r    <= 1'b0;
          restore_done_r <= 1'b0;
          out_enable_r   <= 1'b0;
          out_landed_r   <= 1'b0;
          save_sent_r    <= 1'b0;
          save_armed_r   <= 1'b0;
          undec_r        <= '0;
          phase_in_r     <= '0;
          tau_start_r    <= '0;
          header_ok_r    <= 1'b0;
          rwait_r        <= '0;
          hdr_pass_r     <= 1'b0;
          hdr_sent_r     <= 1'b0;
          hdr_done_r     <= 1'b0;
        end
        ST_CHECK: begin
          out_words_r    <= first_words;
          restore_done_r <= !cfg.cont;
          out_enable_r   <= !cfg.cont && (first_words != '0);
        end
        ST_RCHECK: begin
          out_words_r <= cont_words;
          restoring_r <= 1'b1;
          rwait_r     <= rwait_r + 1'b1;
        end
        ST_DECODE: begin
          if (rwait_r <= 3'(SPREAD_LAT)) begin
            rwait_r <= rwait_r + 1'b1;
          end
          if (restoring_r && rd_take && sbeat_r == SBEAT_W'(STATE_BEATS - 1)) begin
            restoring_r    <= 1'b0;
            restore_done_r <= 1'b1;
            out_enable_r   <= out_words_r != '0;
          end
          if (out_enable_r && i_strm_rsp[VPORT_OUT].wr_last) begin
            out_landed_r <= 1'b1;
          end
          if (state_nxt == ST_SAVE) begin
            sbeat_r <= '0;
          end
        end
        ST_SAVE: begin
          save_sent_r  <= 1'b1;
          save_armed_r <= save_sent_r || out_landed_r;
          hdr_sent_r   <= hdr_pass_r;
          if (!hdr_pass_r && sbeat_r == SBEAT_W'(STATE_BEATS) && i_strm_rsp[VPORT_OUT].wr_last) begin
            hdr_pass_r <= 1'b1;
          end
          if (save_take && hdr_pass_r) begin
            hdr_done_r <= 1'b1;
          end
          if (save_take && !hdr_pass_r && sbeat_r == SBEAT_W'(SB_HEADER)) begin
            hdr_beat_r        <= save_data;
            hdr_beat_r[31:16] <= STATE_MARKER;
          end
        end
        default: ;
      endcase

      if (rd_take) begin
        sbeat_r <= sbeat_r + 1'b1;
        if (sbeat_r == SBEAT_W'(SB_HEADER)) begin
          undec_r <= header[6:0];
          phase_in_r <= header[10:8];
          tau_start_r <= i_strm_rsp[VPORT_OUT].rd_data[1];
          header_ok_r <= (header[31:16] == STATE_MARKER) && (header[6:0] == undec_want)
                      && (header[10:8] <= cfg.period_m1);
        end
      end
      if (save_take && !hdr_pass_r) begin
        sbeat_r <= sbeat_r + 1'b1;
      end

      if (state_r == ST_END) begin
        cpl_valid_r <= 1'b1;
        cpl_r       <= cpl_nxt;
      end else if (i_cpl_ready) begin
        cpl_valid_r <= 1'b0;
      end

      idle_r <= (state_nxt == ST_IDLE) && i_queue_empty_nxt && !start_fast;
      kill_ack_r <= i_kill.valid && !i_queue_has_group
                 && !(running_nxt && i_kill.groups[job_nxt.group]);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Outputs that offer a transfer are held low in the cycle in which reset is
  // sampled, when their registers still hold the value from before it.
  always_comb begin
    o_strm_ctl = ctl_r;
    for (int p = 0; p < NUM_VPORT; p++) begin
      o_strm_ctl[p].load = ctl_r[p].load && i_rst_n;
      o_strm_ctl[p].drop = ctl_r[p].drop && i_rst_n;
    end
  end

  always_comb begin
    o_strm_req = '0;
    o_strm_req[VPORT_OUT].rd_ready = rd_open && !stop;
    if (state_r == ST_SAVE) begin
      o_strm_req[VPORT_OUT].wr_valid = save_valid;
      o_strm_req[VPORT_OUT].wr_mask  = '1;
      o_strm_req[VPORT_OUT].wr_data  = save_data;
    end else begin
      o_strm_req[VPORT_OUT].wr_valid = i_wr_valid && !stop;
      o_strm_req[VPORT_OUT].wr_mask  = i_wr_mask;
      o_strm_req[VPORT_OUT].wr_data  = i_wr_data;
    end
  end

  assign o_wr_ready = (state_r == ST_DECODE) && !stop && i_strm_rsp[VPORT_OUT].wr_ready;

  assign o_cpl_valid = cpl_valid_r && i_rst_n;
  assign o_cpl = cpl_r;
  assign o_idle = idle_r;
  assign o_kill_ack = kill_ack_r;

  // Datapath set-up
  assign o_bm_init = dec_init;
  assign o_len = cfg.len;
  assign o_in_count = job_r.desc[VPORT_IN].count;
  assign o_keep0 = cfg.keep0;
  assign o_keep1 = cfg.keep1;
  assign o_period_m1 = cfg.period_m1;
  assign o_phase = phase_in_r;
  assign o_run = run;

  // The traceback may read the survivor memory one cycle past a kill or a
  // fault, because it writes nothing outside the unit then, and this keeps
  // the kill input off the RAM pins.
  assign o_trace_run = (state_r == ST_DECODE) && !i_runout;

  assign o_cfg_load = state_r == ST_CHECK;
  assign o_g0 = cfg.g0;
  assign o_g1 = cfg.g1;
  assign o_acs_init = dec_init && cfg.first;
  assign o_equal = cfg.equal;
  assign o_pm_load = rd_seen && sbeat_r >= SBEAT_W'(SB_PM) && sbeat_r < SBEAT_W'(SB_SLOTS);
  assign o_pm_beat = 3'(sbeat_r - SBEAT_W'(SB_PM));
  // Restored metrics take no step before their spread check
  logic spread_wait;
  assign spread_wait = cfg.cont && (rwait_r <= 3'(SPREAD_LAT));
  assign o_acs_step = run && i_bm_valid && !i_acs_hold && !spread_wait;

  assign o_tr_init = dec_init;
  assign o_undec = undec_r;
  assign o_end = REL_W'(undec_r) + REL_W'(cfg.len);
  assign o_last = cfg.last;
  assign o_trunc = cfg.trunc;
  assign o_carry_bytes = carry_bytes;
  assign o_out_words    = (state_r == ST_CHECK) ? first_words
                        : (state_r == ST_RCHECK) ? cont_words : out_words_r;
  assign o_restore_done = restore_done_r;
  assign o_out_enable = out_enable_r && (state_r == ST_DECODE) && !stop;
  assign o_rs_valid = rd_seen;
  assign o_rs_beat = sbeat_r;
  assign o_rs_data = i_strm_rsp[VPORT_OUT].rd_data;
  // The bank registers the load, so the wr_ready seen in the cycle after it
  // still belongs to the old descriptor. A job that wrote no output word can
  // reach the save with its issued write stream still open, and a beat taken
  // there would be lost, so its save waits one more cycle.
  assign o_save_start = (state_r == ST_SAVE) && !save_armed_r && (save_sent_r || out_landed_r);
  assign o_save_beat = sbeat_r;
  assign o_save_take = save_seen;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Checks that reach across an edge sample i_rst_n at their start, and checks
  // that look back need $past(i_rst_n). disable iff reads the current i_rst_n,
  // so it misses a reset of one cycle that is driven at the clock edge, and
  // $past after such a reset returns the value from before it.
  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));

  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      i_kill.valid
  ) |-> ##[0:3] (o_kill_ack || !i_kill.valid));

  a_kill_ack_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_kill_ack |-> $past(
      i_kill.valid
  ));

  a_fast_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && i_job_ready && i_job.fast |-> o_idle);

  a_no_load_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_strm_ctl[0].load && o_strm_ctl[0].drop) && !(o_strm_ctl[1].load && o_strm_ctl[1].drop));

  a_nout_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DECODE && restore_done_r && i_done |-> out_count(
      i_nout, carry_bytes, cfg.last
  ) == out_words_r);

  a_no_write_unless_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_strm_req[VPORT_OUT].wr_valid |-> (state_r == ST_SAVE) || out_enable_r);

endmodule
