// =============================================================================
// ak_cmac_ctl.sv : complex MAC cluster job and pass sequencer
// =============================================================================

module ak_cmac_ctl
  import ak_pkg::*;
  import ak_cmac_pkg::*;
#(
    parameter unit_e UNIT = UNIT_CMAC0
) (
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
    input  logic i_queue_empty,
    input  logic i_queue_empty_nxt,
    input  logic i_queue_has_group,

    // Streams
    output strm_req_t [NUM_CPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_CPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_CPORT-1:0] o_strm_ctl,

    // Completion, kill and status
    output logic  o_cpl_valid,
    output cpl_t  o_cpl,
    input  logic  i_cpl_ready,
    input  kill_t i_kill,
    output logic  o_kill_ack,
    output logic  o_idle,

    // Datapath
    output pass_cfg_t                o_cfg,
    output logic                     o_flush,
    output logic                     o_job_start,
    output logic                     o_pass_start,
    output logic                     o_take,
    output beat_t                    o_take_beat,
    output cbeat_t                   o_rd_a,
    output cbeat_t                   o_rd_b,
    output logic      [         7:0] o_beat_index,
    input  logic                     i_oq_valid,
    input  oq_entry_t                i_oq_head,
    output logic                     o_oq_pop,
    input  logic                     i_oq_empty,
    input  logic                     i_busy,
    input  logic                     i_mat_busy,
    input  logic      [SAMPLE_W-2:0] i_scan_or,
    input  logic      [SAMPLE_W-2:0] i_out_or,
    input  logic      [SATCNT_W-1:0] i_sat_count,
    input  logic                     i_sat_any,
    input  cword_t                   i_dot
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_PASS  = 3'd1,
    ST_DRAIN = 3'd2,
    ST_END   = 3'd3,
    ST_CPL   = 3'd4
  } state_e;

  function automatic logic [HEAD_W-1:0] headroom(input logic [SAMPLE_W-2:0] bits);
    logic [HEAD_W-1:0] result;
    result = HEAD_W'(SAMPLE_W - 1);
    for (int b = 0; b < SAMPLE_W - 1; b++) begin
      if (bits[b]) begin
        result = HEAD_W'(SAMPLE_W - 2 - b);
      end
    end
    return result;
  endfunction

  function automatic sdesc_t fft_desc(input sdesc_t issued, input logic dir, input logic [1:0] size,
                                      input logic [2:0] position, input logic reverse);
    sdesc_t desc;
    desc       = issued;
    desc.dir   = dir;
    desc.mode  = AM_FFT;
    desc.count = 11'd16 << (2 * size);
    desc.step  = {4'd0, reverse, position, 3'(size + 2'd2)};
    return desc;
  endfunction

  function automatic logic [COUNT_W-1:0] full_count(input logic [COUNT_W-1:0] count);
    return (count == '0) ? COUNT_W'(BANK_WORDS) : count;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                           state_r;
  job_t                             job_r;
  pass_cfg_t                        cfg_r;
  logic        [     NUM_CPORT-1:0] rd_ports_r;
  logic        [               1:0] wr_port_r;
  logic        [               1:0] last_port_r;
  logic        [               8:0] beat_r;
  logic        [       COUNT_W-1:0] lag_r;
  logic        [        HEAD_W-1:0] head_r;
  logic signed [               7:0] exp_r;
  cpl_status_e                      status_r;
  logic        [$clog2(OQ_DEPTH):0] res_count_r;
  strm_ctl_t   [     NUM_CPORT-1:0] ctl_r;
  logic                             cpl_valid_r;
  cpl_t                             cpl_r;
  logic                             idle_r;
  logic                             kill_ack_r;
  logic                             pass_start_r;
  logic                             cfg_err_r;
  logic                             job_start_r;

  // Job parameters
  logic        [               1:0] fft_size;
  logic        [               2:0] fft_stages;
  logic        [       COUNT_W-1:0] corr_lags;

  assign fft_size   = job_r.param[0][1:0];
  assign fft_stages = 3'(fft_size) + 3'd2;
  assign corr_lags  = full_count(job_r.desc[CPORT_D].count);

  // ===========================================================================
  // Stream handshakes
  // ===========================================================================

  logic running;
  logic stop;
  logic fault;
  logic take;
  logic last_beat;
  logic reserve;
  logic oq_pop;
  logic wr_idle;
  logic killed;
  logic room;

  assign running = (state_r == ST_PASS) || (state_r == ST_DRAIN);
  assign killed  = i_kill.valid && i_kill.groups[job_r.group];
  assign room    = res_count_r < ($clog2(OQ_DEPTH) + 1)'(OQ_DEPTH);

  ak_cmac_strm u_strm (
      .i_running   (running),
      .i_pass      (state_r == ST_PASS),
      .i_desc_valid(job_r.desc_valid[NUM_CPORT-1:0]),
      .i_killed    (killed),
      .i_cfg_err   (cfg_err_r),
      .i_room      (room),
      .i_mat_busy  (i_mat_busy),
      .i_kind      (cfg_r.kind),
      .i_quad      (cfg_r.quad),
      .i_rd_ports  (rd_ports_r),
      .i_wr_port   (wr_port_r),
      .i_last_port (last_port_r),
      .i_beat      (beat_r),
      .i_lag       (lag_r),
      .i_corr_lags (corr_lags),
      .o_strm_req  (o_strm_req),
      .i_strm_rsp  (i_strm_rsp),
      .i_oq_valid  (i_oq_valid),
      .i_oq_head   (i_oq_head),
      .o_oq_pop    (oq_pop),
      .o_fault     (fault),
      .o_stop      (stop),
      .o_take      (take),
      .o_reserve   (reserve),
      .o_last_beat (last_beat),
      .o_wr_idle   (wr_idle),
      .o_take_beat (o_take_beat),
      .o_rd_a      (o_rd_a),
      .o_rd_b      (o_rd_b)
  );

  assign o_take       = take;
  assign o_oq_pop     = oq_pop;
  assign o_beat_index = beat_r[7:0];

  // ===========================================================================
  // Pass sequencing
  // ===========================================================================

  logic need_idle;
  logic drained;

  assign need_idle = (wr_port_r != WPORT_NONE)
                  && ((cfg_r.kind != PK_CORR) || (lag_r == corr_lags - 1'b1));
  assign drained = !i_busy && i_oq_empty && (!need_idle || wr_idle);

  logic start_queued;
  logic start_fast;
  job_t start_job;

  assign start_fast   = (state_r == ST_IDLE) && i_job_valid && i_job_ready && i_job.fast
                     && i_queue_empty && !(i_kill.valid && i_kill.groups[i_job.group]);
  assign start_queued = (state_r == ST_IDLE) && i_pick_valid && !start_fast;

  // The issued job is chosen whenever it could start fast, which needs an
  // empty queue, so nothing can be picked then. The select stays off the
  // kill and ready terms of start_fast.
  logic fast_pick;

  assign fast_pick = i_job_valid && i_job.fast && i_queue_empty;
  assign start_job = fast_pick ? i_job : i_pick_job;

  // Configuration check at the start of a job, on both candidates so that
  // the choice between them comes after the check
  logic fast_ok;
  logic pick_ok;
  logic start_ok;

  ak_cmac_check u_check_fast (
      .i_op        (i_job.op),
      .i_param     (i_job.param[0][7:0]),
      .i_desc_valid(i_job.desc_valid),
      .i_desc      (i_job.desc),
      .o_ok        (fast_ok)
  );

  ak_cmac_check u_check_pick (
      .i_op        (i_pick_job.op),
      .i_param     (i_pick_job.param[0][7:0]),
      .i_desc_valid(i_pick_job.desc_valid),
      .i_desc      (i_pick_job.desc),
      .o_ok        (pick_ok)
  );

  assign start_ok = fast_pick ? fast_ok : pick_ok;

  assign o_start  = start_queued;
  assign o_bypass = start_fast;

  state_e                      state_nxt;
  job_t                        job_nxt;
  pass_cfg_t                   cfg_nxt;
  logic        [NUM_CPORT-1:0] rd_ports_nxt;
  logic        [          1:0] wr_port_nxt;
  logic        [          1:0] last_port_nxt;
  logic        [  COUNT_W-1:0] lag_nxt;
  logic        [   HEAD_W-1:0] head_nxt;
  logic signed [          7:0] exp_nxt;
  cpl_status_e                 status_nxt;
  strm_ctl_t   [NUM_CPORT-1:0] ctl_nxt;
  logic                        new_pass;

  // Stream roles of one pass
  typedef struct packed {
    pass_e                kind;
    logic [2:0]           stage;
    logic [SHIFT_W-1:0]   shift;
    logic [NUM_CPORT-1:0] rd_ports;
    logic [1:0]           wr_port;
    logic [1:0]           last_port;
  } pass_t;

  function automatic pass_t pass_setup(input pass_e kind, input logic [2:0] stage,
                                       input logic [HEAD_W-1:0] head,
                                       input logic [SHIFT_W-1:0] shift);
    pass_t pass;
    pass.kind      = kind;
    pass.stage     = stage;
    pass.shift     = shift;
    pass.rd_ports  = 3'b001;
    pass.wr_port   = WPORT_NONE;
    pass.last_port = 2'(CPORT_A);
    case (kind)
      PK_FFT: begin
        pass.rd_ports  = stage[0] ? 3'b010 : 3'b001;
        pass.wr_port   = stage[0] ? 2'(CPORT_A) : 2'(CPORT_B);
        pass.last_port = stage[0] ? 2'(CPORT_B) : 2'(CPORT_A);
        pass.shift     = SHIFT_W'(TW_FRAC + GUARD_BITS) - SHIFT_W'(head);
      end
      PK_DOT: begin
        pass.rd_ports = 3'b011;
      end
      PK_VMUL, PK_VSUM, PK_CORR: begin
        pass.rd_ports = 3'b011;
        pass.wr_port  = 2'(CPORT_D);
      end
      PK_MLOAD: begin
        pass.rd_ports  = 3'b010;
        pass.last_port = 2'(CPORT_B);
      end
      PK_MAT: begin
        pass.wr_port = 2'(CPORT_D);
      end
      default: ;
    endcase
    return pass;
  endfunction

  pass_t pass_nxt;

  // A lane-sum field other than zero makes a VMUL a lane-sum pass
  function automatic pass_e vmul_kind(input logic [1:0] lane_sum);
    return (lane_sum != CMAC_SUM_NONE) ? PK_VSUM : PK_VMUL;
  endfunction

  logic [NUM_LANE*ALIGN_W-1:0] fast_align;
  logic [NUM_LANE*ALIGN_W-1:0] pick_align;

  assign fast_align = i_job.param[1][NUM_LANE*ALIGN_W-1:0];
  assign pick_align = i_pick_job.param[1][NUM_LANE*ALIGN_W-1:0];

  // Datapath configuration taken in the idle state, with the first pass of a
  // job that starts. It is formed for the issued and the picked job apart, so
  // that the choice between them comes last.
  function automatic pass_cfg_t idle_cfg(input logic [OP_W-1:0] op, input logic [11:0] param,
                                         input logic [NUM_LANE*ALIGN_W-1:0] align,
                                         input logic starting);
    pass_cfg_t cfg;
    logic      known;
    /* verilator lint_off UNUSEDSIGNAL */
    pass_t     pass;
    /* verilator lint_on UNUSEDSIGNAL */
    cfg         = '0;
    cfg.inverse = param[2];
    cfg.conj    = param[5] && (op != CMAC_OP_FFT);
    cfg.shift   = param[4:0];
    cfg.rows    = param[9:8];
    cfg.cols    = param[11:10];
    known       = 1'b1;
    pass        = pass_setup(PK_SCAN, 3'd0, '0, param[4:0]);
    case (op)
      CMAC_OP_FFT: pass = pass_setup(param[3] ? PK_SCAN : PK_FFT, 3'd0, param[7:4], param[4:0]);
      CMAC_OP_DOT: pass = pass_setup(PK_DOT, 3'd0, '0, param[4:0]);
      CMAC_OP_CORR: pass = pass_setup(PK_CORR, 3'd0, '0, param[4:0]);
      CMAC_OP_VMUL: begin
        pass = pass_setup(vmul_kind(param[7:6]), 3'd0, '0, param[4:0]);
        if (param[7:6] != CMAC_SUM_NONE) begin
          cfg.quad  = param[7];
          cfg.align = align;
        end
      end
      CMAC_OP_MATVEC: pass = pass_setup(PK_MLOAD, 3'd0, '0, param[4:0]);
      default: known = 1'b0;
    endcase
    if (starting && known) begin
      cfg.kind  = pass.kind;
      cfg.stage = pass.stage;
      cfg.shift = pass.shift;
    end
    return cfg;
  endfunction

  always_comb begin
    cfg_nxt       = cfg_r;
    rd_ports_nxt  = rd_ports_r;
    wr_port_nxt   = wr_port_r;
    last_port_nxt = last_port_r;
    if (state_r == ST_IDLE) begin
      cfg_nxt = fast_pick ? idle_cfg(i_job.op, i_job.param[0][11:0], fast_align, start_fast) :
          idle_cfg(i_pick_job.op, i_pick_job.param[0][11:0], pick_align, start_queued);
    end
    if (new_pass) begin
      if (state_r != ST_IDLE) begin
        cfg_nxt.kind  = pass_nxt.kind;
        cfg_nxt.stage = pass_nxt.stage;
        cfg_nxt.shift = pass_nxt.shift;
      end
      rd_ports_nxt  = pass_nxt.rd_ports;
      wr_port_nxt   = pass_nxt.wr_port;
      last_port_nxt = pass_nxt.last_port;
    end
  end

  always_comb begin
    state_nxt  = state_r;
    job_nxt    = job_r;
    lag_nxt    = lag_r;
    head_nxt   = head_r;
    exp_nxt    = exp_r;
    status_nxt = status_r;
    new_pass   = 1'b0;
    pass_nxt   = '0;
    for (int p = 0; p < NUM_CPORT; p++) begin
      ctl_nxt[p]      = '0;
      ctl_nxt[p].desc = job_r.desc[p];
    end

    case (state_r)
      ST_IDLE: begin
        if (start_fast || start_queued) begin
          job_nxt    = start_job;
          lag_nxt    = '0;
          exp_nxt    = '0;
          status_nxt = CST_DONE;
          state_nxt  = ST_PASS;
          for (int p = 0; p < NUM_CPORT; p++) begin
            ctl_nxt[p].desc = start_job.desc[p];
            ctl_nxt[p].load = start_job.desc_valid[p] && !start_job.fast;
          end
          case (start_job.op)
            CMAC_OP_FFT: begin
              head_nxt = start_job.param[0][7:4];
              new_pass = 1'b1;
              pass_nxt = pass_setup(start_job.param[0][3] ? PK_SCAN : PK_FFT, 3'd0, head_nxt,
                                    start_job.param[0][4:0]);
            end
            CMAC_OP_DOT: begin
              new_pass = 1'b1;
              pass_nxt = pass_setup(PK_DOT, 3'd0, '0, start_job.param[0][4:0]);
            end
            CMAC_OP_CORR: begin
              new_pass = 1'b1;
              pass_nxt = pass_setup(PK_CORR, 3'd0, '0, start_job.param[0][4:0]);
            end
            CMAC_OP_VMUL: begin
              new_pass = 1'b1;
              pass_nxt =
                  pass_setup(vmul_kind(start_job.param[0][7:6]), 3'd0, '0, start_job.param[0][4:0]);
            end
            CMAC_OP_MATVEC: begin
              new_pass = 1'b1;
              pass_nxt = pass_setup(PK_MLOAD, 3'd0, '0, start_job.param[0][4:0]);
            end
            default: begin
              state_nxt  = ST_END;
              status_nxt = CST_ERROR;
            end
          endcase
        end
      end

      ST_PASS, ST_DRAIN: begin
        // Descriptors of the next pass are formed whatever the stop and drain
        // terms, which only gate the loads, so that the kill stays off the
        // wide descriptor selects
        case (cfg_r.kind)
          PK_CORR: begin
            ctl_nxt[CPORT_A].desc.base  = job_r.desc[CPORT_A].base + WORD_AW'(lag_r + 1'b1);
            ctl_nxt[CPORT_A].desc.count = job_r.desc[CPORT_B].count;
            ctl_nxt[CPORT_A].desc.mode  = AM_LINEAR;
            ctl_nxt[CPORT_A].desc.dir   = DIR_READ;
            ctl_nxt[CPORT_A].desc.step  = '0;
          end
          PK_SCAN: begin
            ctl_nxt[CPORT_A].desc = fft_desc(job_r.desc[CPORT_A], DIR_READ, fft_size, 3'd0, 1'b1);
          end
          PK_FFT: begin
            ctl_nxt[CPORT_A].desc =
                fft_desc(job_r.desc[CPORT_A], !cfg_r.stage[0], fft_size, cfg_r.stage + 3'd1, 1'b0);
            ctl_nxt[CPORT_B].desc =
                fft_desc(job_r.desc[CPORT_B], cfg_r.stage[0], fft_size, cfg_r.stage + 3'd1, 1'b0);
          end
          default: ;
        endcase

        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = cfg_err_r ? CST_ERROR : (fault ? CST_BOUNDS : CST_ABORTED);
        end else if (state_r == ST_PASS) begin
          // Lags of a correlation follow each other without a drain,
          // because no lag reads what another one writes.
          if (take && last_beat && cfg_r.kind == PK_CORR && lag_r != corr_lags - 1'b1) begin
            lag_nxt               = lag_r + 1'b1;
            new_pass              = 1'b1;
            pass_nxt              = pass_setup(PK_CORR, 3'd0, '0, job_r.param[0][4:0]);
            ctl_nxt[CPORT_A].load = 1'b1;
            ctl_nxt[CPORT_B].load = 1'b1;
          end else if (take && last_beat) begin
            state_nxt = ST_DRAIN;
          end
        end else if (drained) begin
          case (cfg_r.kind)
            PK_SCAN: begin
              head_nxt = headroom(i_scan_or);
              new_pass = 1'b1;
              pass_nxt = pass_setup(PK_FFT, 3'd0, head_nxt, job_r.param[0][4:0]);
              state_nxt = ST_PASS;
              ctl_nxt[CPORT_A].load = 1'b1;
            end
            PK_FFT: begin
              exp_nxt  = exp_r + 8'(GUARD_BITS) - 8'(head_r);
              head_nxt = headroom(i_out_or);
              if (cfg_r.stage + 3'd1 < fft_stages) begin
                new_pass = 1'b1;
                pass_nxt = pass_setup(PK_FFT, cfg_r.stage + 3'd1, head_nxt, job_r.param[0][4:0]);
                state_nxt = ST_PASS;
                ctl_nxt[CPORT_A].load = 1'b1;
                ctl_nxt[CPORT_B].load = 1'b1;
              end else begin
                state_nxt = ST_END;
              end
            end
            PK_MLOAD: begin
              new_pass  = 1'b1;
              pass_nxt  = pass_setup(PK_MAT, 3'd0, '0, job_r.param[0][4:0]);
              state_nxt = ST_PASS;
            end
            default: begin
              state_nxt = ST_END;
            end
          endcase
        end
      end

      ST_END: begin
        state_nxt = ST_CPL;
        for (int p = 0; p < NUM_CPORT; p++) begin
          ctl_nxt[p].drop = job_r.desc_valid[p];
        end
        if (status_r == CST_DONE && i_sat_any) begin
          status_nxt = CST_SATURATED;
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
    cpl_nxt.unit   = UNIT;
    cpl_nxt.ctx    = job_r.ctx;
    cpl_nxt.group  = job_r.group;
    cpl_nxt.epoch  = job_r.epoch;
    cpl_nxt.slot   = job_r.slot;
    cpl_nxt.status = status_nxt;
    if (status_r == CST_DONE) begin
      cpl_nxt.result[1] = XLEN'(i_sat_count);
      if (job_r.op == CMAC_OP_FFT) begin
        cpl_nxt.result[0]        = XLEN'(exp_r);
        cpl_nxt.result[1][19:16] = head_r;
        cpl_nxt.result[1][20]    = fft_stages[0];
      end else if (job_r.op == CMAC_OP_DOT) begin
        cpl_nxt.result[0] = i_dot;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic running_nxt;
  assign running_nxt = (state_nxt == ST_PASS) || (state_nxt == ST_DRAIN) || (state_nxt == ST_END);

  // Job of the killed groups running in the next cycle. A fast start never
  // counts, because it is refused for a killed group, and it only happens
  // with an empty queue, when nothing can be picked. This keeps the issue
  // port off the acknowledge path.
  logic kill_hit;

  always_comb begin
    if (state_r == ST_IDLE) begin
      kill_hit = i_pick_valid && i_kill.groups[i_pick_job.group];
    end else begin
      kill_hit = running_nxt && i_kill.groups[job_r.group];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      cfg_r        <= '0;
      rd_ports_r   <= '0;
      wr_port_r    <= WPORT_NONE;
      last_port_r  <= '0;
      beat_r       <= '0;
      lag_r        <= '0;
      head_r       <= '0;
      exp_r        <= '0;
      status_r     <= CST_DONE;
      res_count_r  <= '0;
      ctl_r        <= '0;
      cpl_valid_r  <= 1'b0;
      idle_r       <= 1'b0;
      kill_ack_r   <= 1'b0;
      pass_start_r <= 1'b0;
      cfg_err_r    <= 1'b0;
      job_start_r  <= 1'b0;
      job_r        <= '0;
    end else begin
      state_r      <= state_nxt;
      job_r        <= job_nxt;
      cfg_r        <= cfg_nxt;
      rd_ports_r   <= rd_ports_nxt;
      wr_port_r    <= wr_port_nxt;
      last_port_r  <= last_port_nxt;
      lag_r        <= lag_nxt;
      head_r       <= head_nxt;
      exp_r        <= exp_nxt;
      status_r     <= status_nxt;
      ctl_r        <= ctl_nxt;
      pass_start_r <= new_pass;
      job_start_r  <= (state_r == ST_IDLE) && (state_nxt != ST_IDLE);
      if (state_r == ST_IDLE) cfg_err_r <= !start_ok;
      else if (state_r == ST_END) cfg_err_r <= 1'b0;

      if (new_pass) begin
        beat_r <= '0;
      end else if (take) begin
        beat_r <= beat_r + 1'b1;
      end

      if (stop) begin
        res_count_r <= '0;
      end else begin
        res_count_r <= res_count_r + ($clog2(OQ_DEPTH) + 1)'(take && reserve) -
            ($clog2(OQ_DEPTH) + 1)'(oq_pop);
      end

      if (state_r == ST_END) begin
        cpl_valid_r <= 1'b1;
        cpl_r       <= cpl_nxt;
      end else if (i_cpl_ready) begin
        cpl_valid_r <= 1'b0;
      end

      idle_r <= (state_nxt == ST_IDLE) && i_queue_empty_nxt && !start_fast;
      kill_ack_r <= i_kill.valid && !i_queue_has_group && !kill_hit;
    end
  end

  // Outputs that offer a transfer are held low in the cycle in which reset is
  // sampled, when their registers still hold the value from before it.
  always_comb begin
    o_strm_ctl = ctl_r;
    for (int p = 0; p < NUM_CPORT; p++) begin
      o_strm_ctl[p].load = ctl_r[p].load && i_rst_n;
      o_strm_ctl[p].drop = ctl_r[p].drop && i_rst_n;
    end
  end

  assign o_cpl_valid  = cpl_valid_r && i_rst_n;
  assign o_cpl        = cpl_r;
  assign o_idle       = idle_r;
  assign o_kill_ack   = kill_ack_r;
  assign o_cfg        = cfg_r;
  assign o_flush      = stop;
  assign o_job_start  = job_start_r;
  assign o_pass_start = pass_start_r;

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

  a_fast_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && i_job_ready && i_job.fast |-> o_idle);

  a_take_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == ST_PASS);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_count_r <= ($clog2(
      OQ_DEPTH
  ) + 1)'(OQ_DEPTH));

  // A write beat stays offered until taken, unless the job is stopped
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && oq_pop == 1'b0 && i_oq_valid && running && !stop && wr_port_r != WPORT_NONE
    |=> i_oq_valid && $stable(
      i_oq_head
  ));

  a_kill_ack_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_kill_ack |-> $past(
      i_kill.valid
  ));

  a_no_read_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> o_strm_req[0].rd_ready == 1'b0 && o_strm_req[1].rd_ready == 1'b0
    && o_strm_req[2].rd_ready == 1'b0);

  a_idle_cfg_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE && new_pass |-> cfg_nxt.kind == pass_nxt.kind
    && cfg_nxt.stage == pass_nxt.stage && cfg_nxt.shift == pass_nxt.shift);

  a_no_load_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_strm_ctl[0].load && o_strm_ctl[0].drop) && !(o_strm_ctl[1].load && o_strm_ctl[1].drop)
    && !(o_strm_ctl[2].load && o_strm_ctl[2].drop));

  // Acknowledge bound
  logic [7:0] kill_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_kill.valid) kill_len_r <= '0;
    else if (kill_len_r != '1) kill_len_r <= kill_len_r + 8'd1;
  end

  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid && kill_len_r >= 8'(CMAC_ACK_MAX) |-> o_kill_ack);

endmodule
