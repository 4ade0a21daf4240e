// =============================================================================
// ak_calu_ctl.sv : complex ALU cluster job sequencer
// =============================================================================

module ak_calu_ctl
  import ak_pkg::*;
  import ak_calu_pkg::*;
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
    input  logic i_queue_empty,
    input  logic i_queue_empty_nxt,
    input  logic i_queue_has_group,

    // Streams
    output strm_req_t [NUM_APORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_APORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_APORT-1:0] o_strm_ctl,

    // Completion, kill and status
    output logic  o_cpl_valid,
    output cpl_t  o_cpl,
    input  logic  i_cpl_ready,
    input  kill_t i_kill,
    output logic  o_kill_ack,
    output logic  o_idle,

    // Datapath
    output calu_cfg_t                o_cfg,
    output logic                     o_job_start,
    output logic                     o_flush,
    output logic                     o_take,
    output cbeat_t                   o_rd_a,
    output cbeat_t                   o_rd_b,
    output logic      [NUM_LANE-1:0] o_mask,
    output logic                     o_last,
    input  logic                     i_oq_valid,
    input  oq_entry_t                i_oq_head,
    output logic                     o_oq_pop,
    input  logic                     i_oq_empty,
    input  logic                     i_busy,
    input  logic      [SATCNT_W-1:0] i_sat_count,
    input  logic                     i_sat_any,
    input  logic      [    XLEN-1:0] i_max_value,
    input  logic      [ COUNT_W-1:0] i_max_index,
    input  logic      [ PHASE_W-1:0] i_end_phase
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_CHECK = 3'd1,
    ST_RUN   = 3'd2,
    ST_DRAIN = 3'd3,
    ST_END   = 3'd4,
    ST_CPL   = 3'd5
  } state_e;

  localparam int unsigned TOKEN_W = 4;
  localparam logic [TOKEN_W-1:0] TOKENS_FULL = 4'd8;

  function automatic logic [COUNT_W+1:0] full_count(input logic [COUNT_W-1:0] count);
    return (count == '0) ? (COUNT_W + 2)'(BANK_WORDS) : (COUNT_W + 2)'(count);
  endfunction

  // Descriptor set of each operation: bit 0 A, bit 1 B, bit 2 D
  function automatic logic [NUM_DESC-1:0] desc_set(input logic [OP_W-1:0] op, input logic weight);
    case (op)
      CALU_OP_ADD, CALU_OP_SUB: return 4'b0111;
      CALU_OP_COPY, CALU_OP_MAG2, CALU_OP_ROT, CALU_OP_CORDIC: return 4'b0101;
      CALU_OP_MAX: return 4'b0001;
      CALU_OP_DEMAP: return weight ? 4'b0111 : 4'b0101;
      default: return 4'b0000;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                      state_r;
  job_t                        job_r;
  calu_cfg_t                   cfg_r;
  cpl_status_e                 status_r;
  logic        [    RES_W-1:0] reserved_r;
  logic        [  TOKEN_W-1:0] tokens_r;
  logic        [          3:0] beat_words_r;
  strm_ctl_t   [NUM_APORT-1:0] ctl_r;
  logic                        cpl_valid_r;
  cpl_t                        cpl_r;
  logic                        idle_r;
  logic                        kill_ack_r;
  logic                        job_start_r;

  // ===========================================================================
  // Configuration check
  // ===========================================================================

  logic        [  COUNT_W+1:0] elements;
  logic        [  COUNT_W+3:0] llr_bytes;
  logic        [  COUNT_W+1:0] llr_words;
  logic                        config_ok;

  always_comb begin
    elements  = full_count(job_r.desc[APORT_A].count);
    llr_bytes = (COUNT_W + 4)'(elements) * (COUNT_W + 4)'(bits_per_symbol(job_r.param[0][2:0]));
    llr_words = (COUNT_W + 2)'((llr_bytes + (COUNT_W + 4)'(3)) >> 2);

    config_ok = (job_r.op >= CALU_OP_ADD) && (job_r.op <= CALU_OP_DEMAP);
    if (job_r.desc_valid != desc_set(job_r.op, job_r.param[0][3])) begin
      config_ok = 1'b0;
    end
    if (job_r.desc[APORT_A].dir != DIR_READ) begin
      config_ok = 1'b0;
    end
    if (job_r.desc_valid[APORT_B]) begin
      if (job_r.desc[APORT_B].dir != DIR_READ || full_count(
              job_r.desc[APORT_B].count
          ) != elements) begin
        config_ok = 1'b0;
      end
    end
    if (job_r.desc_valid[APORT_D]) begin
      if (job_r.desc[APORT_D].dir != DIR_WRITE) begin
        config_ok = 1'b0;
      end
      if (job_r.op == CALU_OP_DEMAP) begin
        if (full_count(job_r.desc[APORT_D].count) != llr_words) begin
          config_ok = 1'b0;
        end
      end else if (full_count(job_r.desc[APORT_D].count) != elements) begin
        config_ok = 1'b0;
      end
    end
    if (job_r.op == CALU_OP_DEMAP && job_r.param[0][2:0] > 3'd4) begin
      config_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Read handshake
  // ===========================================================================

  logic                 running;
  logic                 fault;
  logic                 kill_hit;
  logic                 stop;
  logic                 go;
  logic                 all_valid;
  logic                 take;
  logic [NUM_APORT-1:0] rd_ports;

  assign running  = (state_r == ST_CHECK) || (state_r == ST_RUN) || (state_r == ST_DRAIN);
  assign rd_ports = {1'b0, job_r.desc_valid[APORT_B], 1'b1};
  assign kill_hit = i_kill.valid && i_kill.groups[job_r.group];

  always_comb begin
    fault = 1'b0;
    for (int p = 0; p < NUM_APORT; p++) begin
      if (job_r.desc_valid[p] && i_strm_rsp[p].fault) begin
        fault = 1'b1;
      end
    end
  end

  assign stop = running && (kill_hit || fault);

  // A beat is taken only while the output queue has room for its words and
  // the demapper's write rate allows it.
  assign go = (state_r == ST_RUN) && !stop
           && ((reserved_r + RES_W'(beat_words_r)) <= RES_W'(OQ_WORDS))
           && (tokens_r >= beat_words_r);

  always_comb begin
    all_valid = 1'b1;
    for (int p = 0; p < NUM_APORT; p++) begin
      if (rd_ports[p] && !i_strm_rsp[p].rd_valid) begin
        all_valid = 1'b0;
      end
    end
  end

  assign take   = go && all_valid;

  assign o_take = take;
  assign o_rd_a = i_strm_rsp[APORT_A].rd_data;
  assign o_rd_b = i_strm_rsp[APORT_B].rd_data;
  assign o_mask = i_strm_rsp[APORT_A].rd_mask;
  assign o_last = i_strm_rsp[APORT_A].rd_last;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic oq_pop;

  assign oq_pop   = running && i_oq_valid && i_strm_rsp[APORT_D].wr_ready;
  assign o_oq_pop = oq_pop;

  always_comb begin
    for (int p = 0; p < NUM_APORT; p++) begin
      o_strm_req[p].rd_ready = go && rd_ports[p];
      for (int q = 0; q < NUM_APORT; q++) begin
        if (q != p && rd_ports[q] && !i_strm_rsp[q].rd_valid) begin
          o_strm_req[p].rd_ready = 1'b0;
        end
      end
      o_strm_req[p].wr_valid = (p == APORT_D) && running && i_oq_valid;
      o_strm_req[p].wr_mask  = i_oq_head.mask;
      o_strm_req[p].wr_data  = i_oq_head.data;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  logic drained;
  logic start_fast;
  logic start_queued;
  job_t start_job;

  assign drained = !i_busy && i_oq_empty
                && (!job_r.desc_valid[APORT_D] || i_strm_rsp[APORT_D].idle);

  assign start_fast = (state_r == ST_IDLE) && i_job_valid && i_job_ready && i_job.fast
                   && i_queue_empty && !(i_kill.valid && i_kill.groups[i_job.group]);
  assign start_queued = (state_r == ST_IDLE) && i_pick_valid && !start_fast;
  assign start_job = start_fast ? i_job : i_pick_job;
  assign o_start = start_queued;
  assign o_bypass = start_fast;

  state_e                      state_nxt;
  cpl_status_e                 status_nxt;
  strm_ctl_t   [NUM_APORT-1:0] ctl_nxt;

  always_comb begin
    state_nxt  = state_r;
    status_nxt = status_r;
    for (int p = 0; p < NUM_APORT; p++) begin
      ctl_nxt[p]      = '0;
      ctl_nxt[p].desc = job_r.desc[p];
    end

    case (state_r)
      ST_IDLE: begin
        if (start_fast || start_queued) begin
          status_nxt = CST_DONE;
          state_nxt  = ST_CHECK;
          for (int p = 0; p < NUM_APORT; p++) begin
            ctl_nxt[p].desc = start_job.desc[p];
            ctl_nxt[p].load = start_job.desc_valid[p] && !start_job.fast;
          end
        end
      end

      ST_CHECK: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (!config_ok) begin
          state_nxt  = ST_END;
          status_nxt = CST_ERROR;
        end else begin
          state_nxt = ST_RUN;
        end
      end

      ST_RUN, ST_DRAIN: begin
        if (stop) begin
          state_nxt  = ST_END;
          status_nxt = fault ? CST_BOUNDS : CST_ABORTED;
        end else if (state_r == ST_RUN) begin
          if (take && o_last) begin
            state_nxt = ST_DRAIN;
          end
        end else if (drained) begin
          state_nxt = ST_END;
        end
      end

      ST_END: begin
        state_nxt = ST_CPL;
        for (int p = 0; p < NUM_APORT; p++) begin
          ctl_nxt[p].drop = job_r.desc_valid[p];
        end
        if (status_r == CST_DONE && i_sat_any && job_r.op != CALU_OP_MAX) begin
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

  // Datapath configuration of a starting job
  calu_cfg_t start_cfg;

  always_comb begin
    start_cfg            = '0;
    start_cfg.sub        = start_job.op == CALU_OP_SUB;
    start_cfg.copy       = start_job.op == CALU_OP_COPY;
    start_cfg.key_real   = start_job.param[0][0];
    start_cfg.modulation = start_job.param[0][2:0];
    start_cfg.weight     = start_job.param[0][3];
    start_cfg.shift      = start_job.param[0][12:8];
    start_cfg.spacing    = start_job.param[1][15:0];
    start_cfg.scale      = start_job.param[1][31:16];
    start_cfg.freq       = start_job.param[1];
    start_cfg.phase      = start_job.param[2];
    case (start_job.op)
      CALU_OP_MAG2:   start_cfg.path = PATH_MAG;
      CALU_OP_MAX:    start_cfg.path = PATH_MAX;
      CALU_OP_ROT:    start_cfg.path = PATH_ROT;
      CALU_OP_CORDIC: start_cfg.path = PATH_CORDIC;
      CALU_OP_DEMAP:  start_cfg.path = PATH_DEMAP;
      default:        start_cfg.path = PATH_ALU;
    endcase
  end

  // Words reserved in the output queue per beat
  logic [3:0] start_beat_words;

  always_comb begin
    case (start_job.op)
      CALU_OP_MAX:   start_beat_words = 4'd0;
      CALU_OP_DEMAP: start_beat_words = bits_per_symbol(start_job.param[0][2:0]);
      default:       start_beat_words = 4'(NUM_LANE);
    endcase
  end

  // Completion record
  cpl_t cpl_nxt;

  always_comb begin
    cpl_nxt        = '0;
    cpl_nxt.unit   = UNIT_CALU;
    cpl_nxt.ctx    = job_r.ctx;
    cpl_nxt.group  = job_r.group;
    cpl_nxt.epoch  = job_r.epoch;
    cpl_nxt.slot   = job_r.slot;
    cpl_nxt.status = status_nxt;
    if (status_r == CST_DONE) begin
      cpl_nxt.result[1] = XLEN'(i_sat_count);
      case (job_r.op)
        CALU_OP_MAX: begin
          cpl_nxt.result[0] = i_max_value;
          cpl_nxt.result[1] = XLEN'(i_max_index);
        end
        CALU_OP_ROT: cpl_nxt.result[0] = i_end_phase;
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic running_nxt;
  logic job_start;

  assign running_nxt = (state_nxt == ST_CHECK) || (state_nxt == ST_RUN)
                    || (state_nxt == ST_DRAIN) || (state_nxt == ST_END);
  assign job_start = (state_r == ST_IDLE) && (start_fast || start_queued);

  // Job of the killed groups running in the next cycle. In the start cycle
  // job_r still holds the previous job, so the picked job's group is taken
  // there. A fast start never counts, because it is refused for a killed
  // group.
  logic ack_hit;

  always_comb begin
    if (state_r == ST_IDLE) begin
      ack_hit = i_pick_valid && i_kill.groups[i_pick_job.group];
    end else begin
      ack_hit = running_nxt && i_kill.groups[job_r.group];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      status_r     <= CST_DONE;
      cfg_r        <= '0;
      job_r        <= '0;
      reserved_r   <= '0;
      tokens_r     <= TOKENS_FULL;
      beat_words_r <= '0;
      ctl_r        <= '0;
      cpl_valid_r  <= 1'b0;
      cpl_r        <= '0;
      idle_r       <= 1'b0;
      kill_ack_r   <= 1'b0;
      job_start_r  <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      status_r <= status_nxt;
      ctl_r    <= ctl_nxt;
      job_start_r <= job_start;

      if (job_start) begin
        job_r        <= start_job;
        cfg_r        <= start_cfg;
        beat_words_r <= start_beat_words;
      end

      if (job_start || stop) begin
        reserved_r <= '0;
      end else begin
        logic [RES_W-1:0] added;
        added = reserved_r + (take ? RES_W'(beat_words_r) : '0);
        if (oq_pop) begin
          reserved_r <= (added > RES_W'(NUM_LANE)) ? added - RES_W'(NUM_LANE) : '0;
        end else begin
          reserved_r <= added;
        end
      end

      if (job_start) begin
        tokens_r <= TOKENS_FULL;
      end else begin
        logic [TOKEN_W:0] refill;
        refill = (TOKEN_W + 1)'(tokens_r) - (take ? (TOKEN_W + 1)'(beat_words_r) : '0)
               + (TOKEN_W + 1)'(NUM_LANE);
        tokens_r <= (refill > (TOKEN_W + 1)'(TOKENS_FULL)) ? TOKENS_FULL : TOKEN_W'(refill);
      end

      if (state_r == ST_END) begin
        cpl_valid_r <= 1'b1;
        cpl_r       <= cpl_nxt;
      end else if (i_cpl_ready) begin
        cpl_valid_r <= 1'b0;
      end

      idle_r <= (state_nxt == ST_IDLE) && i_queue_empty_nxt && !start_fast;
      kill_ack_r <= i_kill.valid && !i_queue_has_group && !ack_hit;
    end
  end

  // Outputs that offer a transfer are held low in the cycle in which reset is
  // sampled, when their registers still hold the value from before it.
  always_comb begin
    o_strm_ctl = ctl_r;
    for (int p = 0; p < NUM_APORT; p++) begin
      o_strm_ctl[p].load = ctl_r[p].load && i_rst_n;
      o_strm_ctl[p].drop = ctl_r[p].drop && i_rst_n;
    end
  end

  assign o_cpl_valid = cpl_valid_r && i_rst_n;
  assign o_cpl       = cpl_r;
  assign o_idle      = idle_r;
  assign o_kill_ack  = kill_ack_r;
  assign o_cfg       = cfg_r;
  assign o_flush     = stop;
  // The datapath starts a job in the cycle after the start, once the job's
  // configuration is in its register.
  assign o_job_start = job_start_r;

  // Fields of the job message that the cluster does not use after its start
  logic unused_job;
  assign unused_job = ^{job_r.unit, job_r.armed, job_r.deadline, job_r.fast, job_r.ticket,
                        job_r.param[3], job_r.param[2], job_r.param[1], job_r.param[0][31:4]};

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

  a_take_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == ST_RUN);

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= RES_W'(OQ_WORDS));

  a_kill_ack_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_kill_ack |-> $past(
      i_kill.valid
  ));

  // Kill acknowledge bound of the unit document: two cycles
  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill.valid [* 3] |-> o_kill_ack);

  a_no_load_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_strm_ctl[0].load && o_strm_ctl[0].drop) && !(o_strm_ctl[1].load && o_strm_ctl[1].drop)
    && !(o_strm_ctl[2].load && o_strm_ctl[2].drop));

  a_no_read_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> o_strm_req[0].rd_ready == 1'b0 && o_strm_req[1].rd_ready == 1'b0);

endmodule
