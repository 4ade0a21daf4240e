// =============================================================================
// ak_bit.sv : bit accelerator
// =============================================================================

module ak_bit
  import ak_pkg::*;
  import ak_bit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic                      i_job_valid,
    input  job_t                      i_job,
    output logic                      o_job_ready,
    output logic                      o_idle,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Streams IN, OUT, TAB
    output strm_req_t [NUM_BPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_BPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_BPORT-1:0] o_strm_ctl,

    // Completion
    output logic o_cpl_valid,
    output cpl_t o_cpl,
    input  logic i_cpl_ready,

    // Kill
    input  kill_t i_kill,
    output logic  o_kill_ack
);

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic pick_valid;
  job_t pick_job;
  logic start;
  logic bypass;
  logic queue_empty;
  logic queue_empty_nxt;
  logic queue_has_group;
  job_t queue_job;

  // Slot 3 has no port, so ak_mem skips its ticket at once and the queue would
  // never see it served. The slot is left out of the ticket check, and its
  // valid bit rides in ticket[3] so that the job is still refused at its start.
  always_comb begin
    queue_job               = i_job;
    queue_job.desc_valid[3] = 1'b0;
    queue_job.ticket[3]     = TICKET_W'(i_job.desc_valid[3]);
  end

  ak_job_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (i_job_valid),
      .i_job       (queue_job),
      .o_job_ready (o_job_ready),
      .i_bypass    (bypass),
      .i_bank_stat (i_bank_stat),
      .o_pick_valid(pick_valid),
      .o_pick_job  (pick_job),
      .i_start     (start),
      .i_kill      (i_kill),
      .o_has_group (queue_has_group),
      .o_empty     (queue_empty),
      .o_empty_nxt (queue_empty_nxt)
  );

  // ===========================================================================
  // Job control
  // ===========================================================================

  job_t                    job;
  counts_t                 counts;
  logic                    prep;
  logic                    run_start;
  logic                    go;
  logic                    flush;
  logic                    done;
  logic    [1:0][XLEN-1:0] result;
  logic                    oq_empty;
  logic                    deint_op;

  ak_bit_ctl u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (pick_valid),
      .i_pick_job       (pick_job),
      .o_start          (start),
      .i_job_valid      (i_job_valid),
      .i_job            (i_job),
      .i_job_ready      (o_job_ready),
      .o_bypass         (bypass),
      .i_queue_empty_nxt(queue_empty_nxt),
      .i_queue_has_group(queue_has_group),
      .i_strm_rsp       (i_strm_rsp),
      .o_strm_ctl       (o_strm_ctl),
      .o_cpl_valid      (o_cpl_valid),
      .o_cpl            (o_cpl),
      .i_cpl_ready      (i_cpl_ready),
      .i_kill           (i_kill),
      .o_kill_ack       (o_kill_ack),
      .o_idle           (o_idle),
      .o_job            (job),
      .o_counts         (counts),
      .o_prep           (prep),
      .o_run_start      (run_start),
      .o_go             (go),
      .o_flush          (flush),
      .i_done           (done),
      .i_result         (result),
      .i_oq_empty       (oq_empty)
  );

  assign deint_op = (job.op == BIT_OP_DEINT_RC) || (job.op == BIT_OP_DEINT_TAB);

  // ===========================================================================
  // Deinterleaver
  // ===========================================================================

  logic                   space;
  logic                   deint_in_ready;
  logic                   deint_push;
  obeat_t                 deint_beat;
  logic                   deint_done;
  logic   [LLR_CNT_W-1:0] deint_misses;

  ak_bit_deint u_deint (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_run_start(run_start),
      .i_go       (go),
      .i_op       (job.op),
      .i_param0   (job.param[0]),
      .i_llrs     (counts.llrs),
      .i_in_valid (i_strm_rsp[BPORT_IN].rd_valid),
      .i_in_data  (i_strm_rsp[BPORT_IN].rd_data),
      .o_in_ready (deint_in_ready),
      .i_tab_valid(i_strm_rsp[BPORT_TAB].rd_valid),
      .i_tab_data (i_strm_rsp[BPORT_TAB].rd_data),
      .o_tab_ready(o_strm_req[BPORT_TAB].rd_ready),
      .i_space    (space),
      .o_push     (deint_push),
      .o_beat     (deint_beat),
      .o_done     (deint_done),
      .o_misses   (deint_misses)
  );

  // ===========================================================================
  // Word path
  // ===========================================================================

  logic                   word_in_ready;
  logic                   word_push;
  obeat_t                 word_beat;
  logic                   word_done;
  logic   [1:0][XLEN-1:0] word_result;

  ak_bit_word u_word (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_prep     (prep),
      .i_run_start(run_start),
      .i_go       (go),
      .i_op       (job.op),
      .i_param    (job.param),
      .i_counts   (counts),
      .i_in_valid (i_strm_rsp[BPORT_IN].rd_valid),
      .i_in_data  (i_strm_rsp[BPORT_IN].rd_data),
      .o_in_ready (word_in_ready),
      .i_space    (space),
      .o_push     (word_push),
      .o_beat     (word_beat),
      .o_done     (word_done),
      .o_result   (word_result)
  );

  // ===========================================================================
  // Output queue and stream requests
  // ===========================================================================

  logic   push;
  obeat_t beat;

  assign push = deint_op ? deint_push : word_push;
  assign beat = deint_op ? deint_beat : word_beat;

  ak_bit_oq u_oq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_beat (beat),
      .o_space(space),
      .i_go   (go),
      .o_req  (o_strm_req[BPORT_OUT]),
      .i_rsp  (i_strm_rsp[BPORT_OUT]),
      .o_empty(oq_empty)
  );

  always_comb begin
    o_strm_req[BPORT_IN]           = '0;
    o_strm_req[BPORT_IN].rd_ready  = deint_op ? deint_in_ready : word_in_ready;
    o_strm_req[BPORT_TAB].wr_valid = 1'b0;
    o_strm_req[BPORT_TAB].wr_mask  = '0;
    o_strm_req[BPORT_TAB].wr_data  = '0;
  end

  assign done   = deint_op ? deint_done : word_done;
  assign result = deint_op ? {32'd0, XLEN'(deint_misses)} : word_result;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Only the op, params and descriptors reach the datapaths
  logic unused;
  assign unused = ^{queue_empty, job};

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_job_ready
  ) && !$isunknown(
      o_cpl_valid
  ) && !$isunknown(
      o_idle
  ));

  a_job_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_job_ready);

  a_one_push_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(deint_push && word_push));

endmodule
