// =============================================================================
// ak_calu.sv : 4-way complex ALU cluster
// =============================================================================

module ak_calu
  import ak_pkg::*;
  import ak_calu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic                      i_job_valid,
    input  job_t                      i_job,
    output logic                      o_job_ready,
    output logic                      o_idle,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Streams A, B, D
    output strm_req_t [NUM_APORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_APORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_APORT-1:0] o_strm_ctl,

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

  ak_job_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (i_job_valid),
      .i_job       (i_job),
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
  // Sequencer
  // ===========================================================================

  calu_cfg_t                cfg;
  logic                     job_start;
  logic                     flush;
  logic                     take;
  cbeat_t                   rd_a;
  cbeat_t                   rd_b;
  logic      [NUM_LANE-1:0] mask;
  logic                     last;
  logic                     oq_valid;
  oq_entry_t                oq_head;
  logic                     oq_pop;
  logic                     oq_empty;
  logic                     busy;
  logic      [SATCNT_W-1:0] sat_count;
  logic                     sat_any;
  logic      [    XLEN-1:0] max_value;
  logic      [ COUNT_W-1:0] max_index;
  logic      [ PHASE_W-1:0] end_phase;

  ak_calu_ctl u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (pick_valid),
      .i_pick_job       (pick_job),
      .o_start          (start),
      .i_job_valid      (i_job_valid),
      .i_job            (i_job),
      .i_job_ready      (o_job_ready),
      .o_bypass         (bypass),
      .i_queue_empty    (queue_empty),
      .i_queue_empty_nxt(queue_empty_nxt),
      .i_queue_has_group(queue_has_group),
      .o_strm_req       (o_strm_req),
      .i_strm_rsp       (i_strm_rsp),
      .o_strm_ctl       (o_strm_ctl),
      .o_cpl_valid      (o_cpl_valid),
      .o_cpl            (o_cpl),
      .i_cpl_ready      (i_cpl_ready),
      .i_kill           (i_kill),
      .o_kill_ack       (o_kill_ack),
      .o_idle           (o_idle),
      .o_cfg            (cfg),
      .o_job_start      (job_start),
      .o_flush          (flush),
      .o_take           (take),
      .o_rd_a           (rd_a),
      .o_rd_b           (rd_b),
      .o_mask           (mask),
      .o_last           (last),
      .i_oq_valid       (oq_valid),
      .i_oq_head        (oq_head),
      .o_oq_pop         (oq_pop),
      .i_oq_empty       (oq_empty),
      .i_busy           (busy),
      .i_sat_count      (sat_count),
      .i_sat_any        (sat_any),
      .i_max_value      (max_value),
      .i_max_index      (max_index),
      .i_end_phase      (end_phase)
  );

  // ===========================================================================
  // Datapath
  // ===========================================================================

  ak_calu_dp u_dp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_job_start(job_start),
      .i_flush    (flush),
      .i_take     (take),
      .i_rd_a     (rd_a),
      .i_rd_b     (rd_b),
      .i_mask     (mask),
      .i_last     (last),
      .o_oq_valid (oq_valid),
      .o_oq_head  (oq_head),
      .i_oq_pop   (oq_pop),
      .o_oq_empty (oq_empty),
      .o_busy     (busy),
      .o_sat_count(sat_count),
      .o_sat_any  (sat_any),
      .o_max_value(max_value),
      .o_max_index(max_index),
      .o_end_phase(end_phase)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_job_ready
  ) && !$isunknown(
      o_cpl_valid
  ) && !$isunknown(
      o_idle
  ) && !$isunknown(
      o_kill_ack
  ));

  a_job_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_job_ready);

endmodule
