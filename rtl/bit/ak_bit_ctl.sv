// =============================================================================
// ak_bit_ctl.sv : bit accelerator job checks, streams and completion
// =============================================================================

module ak_bit_ctl
  import ak_pkg::*;
  import ak_bit_pkg::*;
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

    // Stream control and status
    input  strm_rsp_t [NUM_BPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_BPORT-1:0] o_strm_ctl,

    // Completion, kill and status
    output logic  o_cpl_valid,
    output cpl_t  o_cpl,
    input  logic  i_cpl_ready,
    input  kill_t i_kill,
    output logic  o_kill_ack,
    output logic  o_idle,

    // Datapaths
    output job_t                    o_job,
    output counts_t                 o_counts,
    output logic                    o_prep,
    output logic                    o_run_start,
    output logic                    o_go,
    output logic                    o_flush,
    input  logic                    i_done,
    input  logic    [1:0][XLEN-1:0] i_result,
    input  logic                    i_oq_empty
);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CHECK1 = 3'd1,
    ST_CHECK2 = 3'd2,
    ST_RUN    = 3'd3,
    ST_END    = 3'd4,
    ST_CPL    = 3'd5
  } state_e;

  localparam int unsigned REQ_W = 24;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                      state_r;
  job_t                        job_r;
  cpl_status_e                 status_r;
  logic        [  NUM_CHK-1:0] chk_r;
  counts_t                     counts_r;
  logic        [         21:0] cells_r;
  logic        [         20:0] rows_used_r;
  logic        [          5:0] degree_r;
  strm_ctl_t   [NUM_BPORT-1:0] ctl_r;
  logic                        cpl_valid_r;
  cpl_t                        cpl_r;
  logic                        idle_r;
  logic                        kill_ack_r;
  logic                        run_start_r;

  // ===========================================================================
  // Start
  // ===========================================================================

  logic                        start_fast;
  logic                        start_queued;
  job_t                        start_job;

  assign start_fast   = (state_r == ST_IDLE) && i_job_valid && i_job_ready && i_job.fast
                     && !(i_kill.valid && i_kill.groups[i_job.group]);
  assign start_queued = (state_r == ST_IDLE) && i_pick_valid && !start_fast;
  always_comb begin
    start_job = i_job;
    if (!start_fast) begin
      start_job               = i_pick_job;
      start_job.desc_valid[3] = i_pick_job.ticket[3][0];
    end
  end

  assign o_start  = start_queued;
  assign o_bypass = start_fast;

  // ===========================================================================
  // Stop on kill or bounds fault
  // ===========================================================================

  logic running;
  logic fault;
  logic stop;

  assign running = (state_r == ST_CHECK1) || (state_r == ST_CHECK2) || (state_r == ST_RUN);

  always_comb begin
    fault = 1'b0;
    for (int p = 0; p < NUM_BPORT; p++) begin
      if (job_r.desc_valid[p] && i_strm_rsp[p].fault) begin
        fault = 1'b1;
      end
    end
  end

  assign stop = running && ((i_kill.valid && i_kill.groups[job_r.group]) || fault);

  // ===========================================================================
  // Configuration checks
  // ===========================================================================

  // First check cycle: the products of the row-column shape
  logic [XLEN-1:0] param0;
  logic [    10:0] rows;
  logic [    10:0] cols;
  logic [     1:0] esize_log;
  logic [    13:0] rows_llr;
  logic [     9:0] row_blocks;
  logic [     5:0] degree;

  assign param0     = job_r.param[0];
  assign rows       = param0[10:0];
  assign cols       = param0[21:11];
  assign esize_log  = param0[23:22];
  assign rows_llr   = 14'(rows) << esize_log;
  assign row_blocks = 10'((rows_llr + 14'd15) >> 4);

  always_comb begin
    degree = '0;
    for (int b = 0; b < 32; b++) begin
      if (job_r.param[1][b]) begin
        degree = 6'(b + 1);
      end
    end
  end

  // Second check cycle: required counts and the failed-check mask
  logic [    REQ_W-1:0] llr_total;
  logic [         15:0] length;
  logic [          5:0] width;
  logic                 op_known;
  logic [NUM_BPORT-1:0] used;
  logic [NUM_BPORT-1:0] dir_needed;
  logic [    REQ_W-1:0] need_in;
  logic [    REQ_W-1:0] need_out;
  logic [    REQ_W-1:0] need_tab;
  logic                 param_bad;
  logic [  NUM_CHK-1:0] chk;

  function automatic logic [REQ_W-1:0] ceil_div(input logic [REQ_W-1:0] value, input int shift);
    return (value + REQ_W'((1 << shift) - 1)) >> shift;
  endfunction

  function automatic logic [REQ_W-1:0] full_count(input logic [COUNT_W-1:0] count);
    return (count == '0) ? REQ_W'(BANK_WORDS) : REQ_W'(count);
  endfunction

  assign length = param0[15:0];
  assign width  = param0[21:16];

  always_comb begin
    llr_total  = REQ_W'(cells_r) << esize_log;
    op_known   = 1'b1;
    used       = 3'b011;
    need_in    = ceil_div(REQ_W'(length), 5);
    need_out   = need_in;
    need_tab   = '0;
    param_bad  = (length == '0) || (length > 16'd32768);
    dir_needed = 3'b010;

    case (job_r.op)
      BIT_OP_DEINT_RC: begin
        need_in = ceil_div(llr_total, 2);
        need_out = need_in;
        param_bad = (rows == '0) || (cols == '0) || (llr_total > REQ_W'(MAX_LLR))
                 || (rows_used_r > 21'(RAM_DEPTH));
      end
      BIT_OP_DEINT_TAB: begin
        used      = 3'b111;
        need_in   = ceil_div(REQ_W'(param0[11:0]), 2);
        need_out  = need_in;
        need_tab  = ceil_div(REQ_W'(param0[11:0]), 1);
        param_bad = (param0[11:0] == '0) || (param0[11:0] > 12'(MAX_LLR));
      end
      BIT_OP_DESCRAMBLE: begin
        param_bad = param_bad || (job_r.param[1] == '0) || (param0[16] && (length < 16'(degree_r)));
      end
      BIT_OP_CRC: begin
        used = 3'b001;
        need_in = ceil_div(REQ_W'(length) + REQ_W'(width), 5);
        param_bad = param_bad || (width == '0) || (width > 6'd32)
                 || (!param0[22] && (length[2:0] != '0));
      end
      BIT_OP_PACK: begin
        need_in   = ceil_div(REQ_W'(length), 2);
        need_out  = ceil_div(REQ_W'(length), 5);
        param_bad = (length == '0) || (length > 16'd4096);
      end
      BIT_OP_UNPACK: begin
        need_out  = ceil_div(REQ_W'(length), 2);
        param_bad = (length == '0) || (length > 16'd4096);
      end
      default: begin
        op_known = 1'b0;
      end
    endcase

    chk = '0;
    if (!op_known) begin
      chk[CHK_OP] = 1'b1;
    end else begin
      chk[CHK_DESC] = (job_r.desc_valid != {1'b0, used});
      for (int p = 0; p < NUM_BPORT; p++) begin
        if (used[p] && job_r.desc_valid[p] && (job_r.desc[p].dir != dir_needed[p])) begin
          chk[CHK_DIR] = 1'b1;
        end
      end
      if ((used[BPORT_IN] && job_r.desc_valid[BPORT_IN] && full_count(
              job_r.desc[BPORT_IN].count
          ) != need_in) || (used[BPORT_OUT] && job_r.desc_valid[BPORT_OUT] && full_count(
              job_r.desc[BPORT_OUT].count
          ) != need_out) || (used[BPORT_TAB] && job_r.desc_valid[BPORT_TAB] && full_count(
              job_r.desc[BPORT_TAB].count
          ) != need_tab)) begin
        chk[CHK_COUNT] = 1'b1;
      end
      chk[CHK_PARAM] = param_bad;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  logic                        out_used;
  logic                        finished;
  state_e                      state_nxt;
  job_t                        job_nxt;
  cpl_status_e                 status_nxt;
  strm_ctl_t   [NUM_BPORT-1:0] ctl_nxt;

  assign out_used = job_r.desc_valid[BPORT_OUT];
  assign finished = i_done && i_oq_empty && (!out_used || i_strm_rsp[BPORT_OUT].idle);

  always_comb begin
    state_nxt  = state_r;
    job_nxt    = job_r;
    status_nxt = status_r;
    for (int p = 0; p < NUM_BPORT; p++) begin
      ctl_nxt[p]      = '0;
      ctl_nxt[p].desc = job_r.desc[p];
    end

    case (state_r)
      ST_IDLE: begin
        if (start_fast || start_queued) begin
          job_nxt    = start_job;
          status_nxt = CST_DONE;
          state_nxt  = ST_CHECK1;
          for (int p = 0; p < NUM_BPORT; p++) begin
            ctl_nxt[p].desc = start_job.desc[p];
            ctl_nxt[p].load = start_job.desc_valid[p] && !start_job.fast;
          end
        end
      end

      ST_CHECK1, ST_CHECK2, ST_RUN: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (state_r == ST_CHECK1) begin
          state_nxt = ST_CHECK2;
        end else if (state_r == ST_CHECK2) begin
          if (chk != '0) begin
            state_nxt  = ST_END;
            status_nxt = CST_ERROR;
          end else begin
            state_nxt = ST_RUN;
          end
        end else if (finished) begin
          state_nxt = ST_END;
        end
      end

      ST_END: begin
        state_nxt = ST_CPL;
        for (int p = 0; p < NUM_BPORT; p++) begin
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
    cpl_nxt.unit   = UNIT_BIT;
    cpl_nxt.ctx    = job_r.ctx;
    cpl_nxt.group  = job_r.group;
    cpl_nxt.epoch  = job_r.epoch;
    cpl_nxt.slot   = job_r.slot;
    cpl_nxt.status = status_r;
    if (status_r == CST_ERROR) begin
      cpl_nxt.result[0] = XLEN'(chk_r);
    end else if (status_r == CST_DONE) begin
      cpl_nxt.result = i_result;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic running_nxt;
  assign running_nxt = (state_nxt == ST_CHECK1) || (state_nxt == ST_CHECK2)
                    || (state_nxt == ST_RUN) || (state_nxt == ST_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      job_r       <= '0;
      status_r    <= CST_DONE;
      chk_r       <= '0;
      counts_r    <= '0;
      cells_r     <= '0;
      rows_used_r <= '0;
      degree_r    <= '0;
      ctl_r       <= '0;
      cpl_valid_r <= 1'b0;
      cpl_r       <= '0;
      idle_r      <= 1'b0;
      kill_ack_r  <= 1'b0;
      run_start_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      job_r    <= job_nxt;
      status_r <= status_nxt;
      ctl_r    <= ctl_nxt;

      // The datapaths start in the first cycle of RUN, when the counts are set
      run_start_r <= (state_r == ST_CHECK2) && (state_nxt == ST_RUN);

      if (state_r == ST_CHECK1) begin
        cells_r     <= rows * cols;
        rows_used_r <= row_blocks * cols;
        degree_r    <= degree;
      end

      if (state_r == ST_CHECK2) begin
        chk_r              <= chk;
        counts_r.in_words  <= WCNT_W'(need_in);
        counts_r.out_words <= WCNT_W'(need_out);
        counts_r.tab_words <= WCNT_W'(need_tab);
        counts_r.llrs      <= (job_r.op == BIT_OP_DEINT_TAB) ? param0[11:0] : LLR_CNT_W'(llr_total);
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

  // Transfers are held low in the cycle in which reset is sampled
  always_comb begin
    o_strm_ctl = ctl_r;
    for (int p = 0; p < NUM_BPORT; p++) begin
      o_strm_ctl[p].load = ctl_r[p].load && i_rst_n;
      o_strm_ctl[p].drop = ctl_r[p].drop && i_rst_n;
    end
  end

  assign o_cpl_valid = cpl_valid_r && i_rst_n;
  assign o_cpl       = cpl_r;
  assign o_idle      = idle_r;
  assign o_kill_ack  = kill_ack_r;
  assign o_job       = job_r;
  assign o_counts    = counts_r;
  assign o_prep      = (state_r == ST_CHECK1);
  assign o_run_start = run_start_r && (state_r == ST_RUN);
  assign o_go        = (state_r == ST_RUN) && !stop && i_rst_n;
  assign o_flush     = stop || (state_r == ST_END);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Acknowledge bound
  logic [7:0] kill_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_kill.valid) begin
      kill_len_r <= '0;
    end else if (kill_len_r != '1) begin
      kill_len_r <= kill_len_r + 8'd1;
    end
  end

  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid && kill_len_r >= 8'(BIT_ACK_MAX) |-> o_kill_ack);

  // Checks that reach across an edge sample i_rst_n at their start, and checks
  // that look back need $past(i_rst_n). disable iff reads the current i_rst_n,
  // so it misses a reset of one cycle that is driven at the clock edge, and
  // $past after such a reset returns the value from before it.
  a_kill_ack_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_kill_ack |-> $past(
      i_kill.valid
  ));

  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));

  a_fast_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && i_job_ready && i_job.fast |-> o_idle);

  a_no_load_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_strm_ctl[0].load && o_strm_ctl[0].drop) && !(o_strm_ctl[1].load && o_strm_ctl[1].drop)
    && !(o_strm_ctl[2].load && o_strm_ctl[2].drop));

  logic unused;
  assign unused = ^{param0[31:24]};

  a_refused_drops_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_END && status_r == CST_ERROR |-> !o_go);

endmodule
