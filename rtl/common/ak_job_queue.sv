// =============================================================================
// ak_job_queue.sv : two-slot unit job queue with deadline pick
// =============================================================================

module ak_job_queue
  import ak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job input
    input  logic i_job_valid,
    input  job_t i_job,
    output logic o_job_ready,
    input  logic i_bypass,

    // Bank tickets
    input bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Start
    output logic o_pick_valid,
    output job_t o_pick_job,
    input  logic i_start,

    // Kill
    input  kill_t i_kill,
    output logic  o_has_group,
    output logic  o_empty,
    output logic  o_empty_nxt
);

  job_t [QUEUE_DEPTH-1:0] job_r;
  logic [QUEUE_DEPTH-1:0] valid_r;
  logic                   ready_r;
  logic                   pick_valid_r;
  logic                   pick_slot_r;

  // ===========================================================================
  // Ticket check and pick
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0] killed;
  logic [QUEUE_DEPTH-1:0] served;
  logic [QUEUE_DEPTH-1:0] eligible;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      killed[i] = valid_r[i] && i_kill.valid && i_kill.groups[job_r[i].group];
      served[i] = 1'b1;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (job_r[i].desc_valid[d]
            && (i_bank_stat[job_r[i].desc[d].bank].ticket_serve != job_r[i].ticket[d])) begin
          served[i] = 1'b0;
        end
      end
      eligible[i] = valid_r[i] && !killed[i] && (served[i] || job_r[i].fast);
    end
  end

  logic signed [TIME_W-1:0] deadline_diff;
  logic                     newer_first;
  logic                     pick_any;
  logic                     pick_slot;

  always_comb begin
    deadline_diff = job_r[1].deadline - job_r[0].deadline;
    newer_first   = job_r[1].armed && (!job_r[0].armed || (deadline_diff < 0));
    pick_any      = 1'b0;
    pick_slot     = 1'b0;
    if (eligible[0] && eligible[1]) begin
      pick_any  = 1'b1;
      pick_slot = (job_r[0].group != job_r[1].group) && newer_first;
    end else if (eligible[0]) begin
      pick_any = 1'b1;
    end else if (eligible[1] && !(valid_r[0] && job_r[0].group == job_r[1].group)) begin
      pick_any  = 1'b1;
      pick_slot = 1'b1;
    end
  end

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic                   enqueue;
  logic [QUEUE_DEPTH-1:0] remove;
  logic                   changed;
  job_t [QUEUE_DEPTH-1:0] job_nxt;
  logic [QUEUE_DEPTH-1:0] valid_nxt;

  always_comb begin
    enqueue = i_job_valid && ready_r && !i_bypass && !(i_kill.valid && i_kill.groups[i_job.group]);

    remove = killed;
    if (i_start) begin
      remove[pick_slot_r] = 1'b1;
    end

    job_nxt   = job_r;
    valid_nxt = valid_r & ~remove;
    if (!valid_nxt[0] && valid_nxt[1]) begin
      job_nxt[0] = job_r[1];
      valid_nxt  = 2'b01;
    end
    if (enqueue) begin
      if (!valid_nxt[0]) begin
        job_nxt[0]   = i_job;
        valid_nxt[0] = 1'b1;
      end else begin
        job_nxt[1]   = i_job;
        valid_nxt[1] = 1'b1;
      end
    end

    changed = enqueue || (remove != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      ready_r      <= 1'b0;
      pick_valid_r <= 1'b0;
      pick_slot_r  <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      ready_r      <= !(&valid_nxt);
      pick_valid_r <= pick_any && !changed;
      pick_slot_r  <= pick_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    job_r <= job_nxt;
  end

  // Held low in the cycle in which reset is sampled, when ready_r is still set
  assign o_job_ready  = ready_r && i_rst_n;
  assign o_pick_valid = pick_valid_r && !killed[pick_slot_r];
  assign o_pick_job   = job_r[pick_slot_r];
  assign o_has_group  = |killed;
  assign o_empty      = valid_r == '0;
  assign o_empty_nxt  = valid_nxt == '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_pick_valid);

  a_no_enqueue_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && o_job_ready |-> !(&valid_r));

  a_order_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && pick_slot_r && valid_r[0] |-> job_r[0].group != job_r[1].group);

endmodule
