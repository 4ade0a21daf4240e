// =============================================================================
// ak_vit.sv : K=7 64-state soft Viterbi decoder
// =============================================================================

module ak_vit
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic                      i_job_valid,
    input  job_t                      i_job,
    output logic                      o_job_ready,
    output logic                      o_idle,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Streams IN, OUT
    output strm_req_t [NUM_VPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_VPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_VPORT-1:0] o_strm_ctl,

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

  logic unused_queue;
  assign unused_queue = queue_empty;

  // ===========================================================================
  // Job control
  // ===========================================================================

  logic                                     bm_init;
  logic        [    LEN_W-1:0]              len;
  logic        [  COUNT_W-1:0]              in_count;
  logic        [  PAT_LEN-1:0]              keep0;
  logic        [  PAT_LEN-1:0]              keep1;
  logic        [  PHASE_W-1:0]              period_m1;
  logic        [  PHASE_W-1:0]              phase_in;
  logic                                     run;
  logic                                     trace_run;
  logic                                     bm_valid;
  logic signed [          3:0][   BM_W-1:0] bm;
  logic                                     runout;
  logic        [  PHASE_W-1:0]              phase_end;
  logic                                     cfg_load;
  logic        [    GEN_W-1:0]              g0;
  logic        [    GEN_W-1:0]              g1;
  logic                                     acs_init;
  logic                                     equal;
  logic                                     pm_load;
  logic        [          2:0]              pm_beat;
  logic                                     acs_step;
  logic                                     acs_hold;
  logic        [PM_FLAT_W-1:0]              pm;
  logic                                     row_valid;
  logic        [NUM_STATE-1:0]              row;
  logic                                     tr_init;
  logic        [  UNDEC_W-1:0]              undec;
  logic        [    REL_W-1:0]              end_rel;
  logic                                     last;
  logic                                     trunc;
  logic        [  COUNT_W-1:0]              out_words;
  logic        [          1:0]              carry_bytes;
  logic                                     restore_done;
  logic                                     out_enable;
  logic                                     rs_valid;
  logic        [  SBEAT_W-1:0]              rs_beat;
  logic        [   BEAT_W-1:0]              rs_data;
  logic                                     rs_stall;
  logic                                     save_start;
  logic        [  SBEAT_W-1:0]              save_beat;
  logic                                     save_take;
  logic        [   BEAT_W-1:0]              save_data;
  logic                                     wr_valid;
  logic        [ NUM_LANE-1:0]              wr_mask;
  logic        [ NUM_LANE-1:0][CWORD_W-1:0] wr_data;
  logic                                     wr_ready;
  logic                                     done;
  logic        [    REL_W-1:0]              nout;
  logic        [  STATE_W-1:0]              end_state;
  logic        [  UNDEC_W-1:0]              undec_end;
  strm_req_t   [NUM_VPORT-1:0]              ctl_strm_req;
  logic                                     in_ready;

  ak_vit_ctl u_ctl (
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
      .o_strm_req       (ctl_strm_req),
      .i_strm_rsp       (i_strm_rsp),
      .o_strm_ctl       (o_strm_ctl),
      .o_cpl_valid      (o_cpl_valid),
      .o_cpl            (o_cpl),
      .i_cpl_ready      (i_cpl_ready),
      .i_kill           (i_kill),
      .o_kill_ack       (o_kill_ack),
      .o_idle           (o_idle),
      .o_bm_init        (bm_init),
      .o_len            (len),
      .o_in_count       (in_count),
      .o_keep0          (keep0),
      .o_keep1          (keep1),
      .o_period_m1      (period_m1),
      .o_phase          (phase_in),
      .o_run            (run),
      .o_trace_run      (trace_run),
      .i_bm_valid       (bm_valid),
      .i_runout         (runout),
      .i_phase_end      (phase_end),
      .o_cfg_load       (cfg_load),
      .o_g0             (g0),
      .o_g1             (g1),
      .o_acs_init       (acs_init),
      .o_equal          (equal),
      .o_pm_load        (pm_load),
      .o_pm_beat        (pm_beat),
      .o_acs_step       (acs_step),
      .i_acs_hold       (acs_hold),
      .i_pm             (pm),
      .o_tr_init        (tr_init),
      .o_undec          (undec),
      .o_end            (end_rel),
      .o_last           (last),
      .o_trunc          (trunc),
      .o_out_words      (out_words),
      .o_carry_bytes    (carry_bytes),
      .o_restore_done   (restore_done),
      .o_out_enable     (out_enable),
      .o_rs_valid       (rs_valid),
      .o_rs_beat        (rs_beat),
      .o_rs_data        (rs_data),
      .i_rs_stall       (rs_stall),
      .o_save_start     (save_start),
      .o_save_beat      (save_beat),
      .o_save_take      (save_take),
      .i_save_data      (save_data),
      .i_wr_valid       (wr_valid),
      .i_wr_mask        (wr_mask),
      .i_wr_data        (wr_data),
      .o_wr_ready       (wr_ready),
      .i_done           (done),
      .i_nout           (nout),
      .i_end_state      (end_state),
      .i_undec_end      (undec_end)
  );

  // The input port is read by the branch metric stage alone
  always_comb begin
    o_strm_req                    = ctl_strm_req;
    o_strm_req[VPORT_IN].rd_ready = in_ready;
  end

  // ===========================================================================
  // Branch metrics
  // ===========================================================================

  ak_vit_bm u_bm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init     (bm_init),
      .i_len      (len),
      .i_in_count (in_count),
      .i_keep0    (keep0),
      .i_keep1    (keep1),
      .i_period_m1(period_m1),
      .i_phase    (phase_in),
      .i_run      (run),
      .i_rd_valid (i_strm_rsp[VPORT_IN].rd_valid),
      .i_rd_data  (i_strm_rsp[VPORT_IN].rd_data),
      .o_rd_ready (in_ready),
      .o_valid    (bm_valid),
      .o_bm       (bm),
      .i_take     (acs_step),
      .o_runout   (runout),
      .o_phase    (phase_end)
  );

  // ===========================================================================
  // Add, compare, select
  // ===========================================================================

  ak_vit_acs u_acs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg_load (cfg_load),
      .i_g0       (g0),
      .i_g1       (g1),
      .i_init     (acs_init),
      .i_equal    (equal),
      .i_pm_load  (pm_load),
      .i_pm_beat  (pm_beat),
      .i_pm_data  (rs_data),
      .i_step     (acs_step),
      .i_bm       (bm),
      .o_pm       (pm),
      .o_row_valid(row_valid),
      .o_row      (row)
  );

  // ===========================================================================
  // Survivors and traceback
  // ===========================================================================

  ak_vit_trace u_trace (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (tr_init),
      .i_undec       (undec),
      .i_end         (end_rel),
      .i_last        (last),
      .i_trunc       (trunc),
      .i_out_words   (out_words),
      .i_carry_bytes (carry_bytes),
      .i_run         (trace_run),
      .i_restore_done(restore_done),
      .i_out_enable  (out_enable),
      .i_acs_step    (acs_step),
      .o_acs_hold    (acs_hold),
      .i_row_valid   (row_valid),
      .i_row         (row),
      .i_pm          (pm),
      .i_rs_valid    (rs_valid),
      .i_rs_beat     (rs_beat),
      .i_rs_data     (rs_data),
      .o_rs_stall    (rs_stall),
      .i_save_start  (save_start),
      .i_save_beat   (save_beat),
      .i_save_take   (save_take),
      .o_save_data   (save_data),
      .o_wr_valid    (wr_valid),
      .o_wr_mask     (wr_mask),
      .o_wr_data     (wr_data),
      .i_wr_ready    (wr_ready),
      .o_done        (done),
      .o_nout        (nout),
      .o_end_state   (end_state),
      .o_undec       (undec_end)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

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

endmodule
