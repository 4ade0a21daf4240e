// =============================================================================
// ak_ctl_leave.sv : leaves, next context, faults and scheduler messages
// =============================================================================

module ak_ctl_leave
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Running context and the scheduler's choices
    input logic               i_run_valid,
    input logic [  CTX_W-1:0] i_run_ctx,
    input logic [NUM_CTX-1:0] i_gone,
    input logic               i_run_first,
    input logic               i_pick1_valid,
    input logic [  CTX_W-1:0] i_pick1_ctx,
    input logic               i_pick2_valid,
    input logic [  CTX_W-1:0] i_pick2_ctx,
    input logic [NUM_CTX-1:0] i_ready,

    // ID stage
    input logic            i_id_valid,
    input logic [XLEN-1:0] i_id_pc,
    input logic [XLEN-1:0] i_id_next_pc,
    input logic            i_id_halt_req,
    input logic            i_id_is_yield,
    input logic            i_id_stall,
    input logic            i_id_late_risk,
    input logic            i_bp_match,
    input logic            i_bp_skip,
    input logic            i_front_hold,
    input logic            i_div_take,

    // EX stage
    input logic                         i_ex_go,
    input logic                         i_ex_pseudo,
    input logic                         i_ex_complete,
    input logic                         i_ex_leave,
    input logic                         i_ex_redirect,
    input logic                         i_ex_abort_own,
    input logic                         i_ex_fault,
    input logic                         i_ex_retry,
    input logic                         i_ex_wait_leave,
    input logic         [    CTX_W-1:0] i_ex_ctx,
    input logic         [     XLEN-1:0] i_ex_pc,
    input logic         [     XLEN-1:0] i_ex_link,
    input logic         [     XLEN-1:0] i_ex_rs1,
    input fault_cause_e                 i_ex_cause,
    input logic         [     XLEN-1:0] i_ex_value,
    input kind_e                        i_ex_kind,
    input logic         [          2:0] i_ex_unit,
    input logic         [NUM_EVENT-1:0] i_ex_pending,
    input logic                         i_job_send,
    input logic         [    CTX_W-1:0] i_id_ctx,

    // Groups and epochs of the contexts
    input logic [NUM_CTX-1:0][GROUP_W-1:0] i_group,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] i_epoch,

    // MEM stage
    input logic              i_mem_evt,
    input logic              i_mem_evt_retry,
    input logic [ CTX_W-1:0] i_mem_ctx,
    input logic [  XLEN-1:0] i_mem_pc,
    input logic              i_mem_bus_reg,
    input logic [ADDR_W-1:0] i_mem_addr,

    // Leave of this cycle
    output logic            o_drop_running,
    output logic            o_id_advance,
    output logic            o_id_halt_now,
    output logic            o_leave_now,
    output logic [XLEN-1:0] o_leave_pc,

    // Next context
    output logic             o_need_pick,
    output logic             o_start_now,
    output logic [CTX_W-1:0] o_start_ctx,

    // Fault of this cycle
    output logic                     o_fault_now,
    output logic         [CTX_W-1:0] o_fault_ctx,
    output fault_cause_e             o_fault_cause,
    output logic         [ XLEN-1:0] o_fault_pc,
    output logic         [ XLEN-1:0] o_fault_value,

    // Scheduler and abort messages
    output ctl2sched_t o_to_sched,
    output abort_req_t o_abort_req
);

  logic                         leave_now;
  leave_e                       leave_kind;
  logic         [     XLEN-1:0] leave_pc;
  logic         [NUM_EVENT-1:0] leave_mask;
  logic         [ NUM_UNIT-1:0] leave_units;
  logic                         leave_bp;
  logic                         id_halt_now;
  logic                         id_advance;
  logic                         drop_running;
  logic                         need_pick;
  logic                         start_now;
  logic         [    CTX_W-1:0] start_ctx;
  logic                         fault_now;
  logic         [    CTX_W-1:0] fault_ctx;
  fault_cause_e                 fault_cause;
  logic         [     XLEN-1:0] fault_pc;
  logic         [     XLEN-1:0] fault_value;
  logic                         mem_evt;
  logic                         mem_evt_retry;

  assign mem_evt       = i_mem_evt;
  assign mem_evt_retry = i_mem_evt_retry;

  logic id_act;
  logic id_yield_now;
  logic id_switch;
  logic pick_ok1;
  logic pick_ok2;

  assign drop_running = i_run_valid && i_gone[i_run_ctx];

  // ID acts only when nothing older squashes it this cycle
  assign id_act = i_rst_n && i_id_valid && !i_front_hold && !drop_running &&
                  !i_ex_leave && !i_ex_redirect && !(i_ex_complete && i_ex_abort_own);

  assign id_halt_now = id_act && i_id_halt_req && !i_id_late_risk;
  assign id_yield_now = id_act && !i_id_halt_req && i_id_is_yield && !i_id_stall && !i_div_take;
  assign id_switch = id_yield_now && !i_run_first;
  assign id_advance = id_act && !i_id_halt_req && !i_id_stall && !i_div_take;

  always_comb begin
    leave_now   = 1'b0;
    leave_kind  = LV_YIELD;
    leave_pc    = i_id_next_pc;
    leave_mask  = '0;
    leave_units = '0;
    leave_bp    = 1'b0;

    if (drop_running) begin
      leave_now = 1'b0;
    end else if (mem_evt) begin
      leave_now  = 1'b1;
      leave_kind = mem_evt_retry ? LV_RETRY : LV_FAULT;
      leave_pc   = i_mem_pc;
      leave_mask = mem_evt_retry ? NUM_EVENT'(1) << EV_RETRY : '0;
    end else if (i_ex_leave) begin
      leave_now = 1'b1;
      leave_pc  = i_ex_pc;
      if (i_ex_fault) begin
        leave_kind = (i_ex_cause == FC_EBREAK) ? LV_HALT : LV_FAULT;
      end else if (i_ex_retry) begin
        leave_kind = LV_RETRY;
        leave_mask = NUM_EVENT'(1) << EV_RETRY;
      end else if (i_ex_wait_leave) begin
        leave_kind = LV_WAIT;
        leave_mask = i_ex_rs1[NUM_EVENT-1:0];
      end else begin
        leave_kind  = LV_VWAIT;
        leave_units = i_ex_rs1[NUM_UNIT-1:0];
      end
    end else if (i_ex_complete && i_ex_abort_own) begin
      leave_now  = 1'b1;
      leave_kind = LV_FAULT;
      leave_pc   = i_ex_link;
    end else if (id_halt_now) begin
      leave_now  = 1'b1;
      leave_kind = LV_HALT;
      leave_pc   = i_id_pc;
      leave_bp   = i_bp_match && !i_bp_skip;
    end else if (id_switch) begin
      leave_now  = 1'b1;
      leave_kind = LV_YIELD;
      leave_pc   = i_id_next_pc;
    end
  end

  // Next context: the registered picks masked with READY now and the leaver
  assign need_pick = i_rst_n && (!i_run_valid || leave_now || drop_running);
  assign pick_ok1  = i_pick1_valid && i_ready[i_pick1_ctx] &&
                     !i_gone[i_pick1_ctx] &&
                     !(i_run_valid && i_pick1_ctx == i_run_ctx);
  assign pick_ok2  = i_pick2_valid && i_ready[i_pick2_ctx] &&
                     !i_gone[i_pick2_ctx] &&
                     !(i_run_valid && i_pick2_ctx == i_run_ctx);
  assign start_now = need_pick && (pick_ok1 || pick_ok2);
  assign start_ctx = pick_ok1 ? i_pick1_ctx : i_pick2_ctx;

  // Faults of this cycle
  always_comb begin
    fault_now   = 1'b0;
    fault_ctx   = i_ex_ctx;
    fault_cause = i_ex_cause;
    fault_pc    = i_ex_pc;
    fault_value = i_ex_value;
    if (mem_evt && !mem_evt_retry) begin
      fault_now   = 1'b1;
      fault_ctx   = i_mem_ctx;
      fault_cause = i_mem_bus_reg ? FC_ACCESS : FC_SCALAR;
      fault_pc    = i_mem_pc;
      fault_value = XLEN'(i_mem_addr);
    end else if (i_ex_go && i_ex_fault) begin
      fault_now = 1'b1;
    end
  end

  assign o_drop_running = drop_running;
  assign o_id_advance   = id_advance;
  assign o_id_halt_now  = id_halt_now;
  assign o_leave_now    = leave_now;
  assign o_leave_pc     = leave_pc;
  assign o_need_pick    = need_pick;
  assign o_start_now    = start_now;
  assign o_start_ctx    = start_ctx;
  assign o_fault_now    = fault_now;
  assign o_fault_ctx    = fault_ctx;
  assign o_fault_cause  = fault_cause;
  assign o_fault_pc     = fault_pc;
  assign o_fault_value  = fault_value;

  // ===========================================================================
  // Scheduler and abort messages
  // ===========================================================================

  logic ex_task;

  assign ex_task = i_ex_complete && !i_ex_pseudo;

  always_comb begin
    o_to_sched                = '0;
    o_to_sched.leave_valid    = leave_now;
    o_to_sched.leave_kind     = leave_kind;
    o_to_sched.leave_ctx      = i_run_ctx;
    o_to_sched.leave_mask     = leave_mask;
    o_to_sched.leave_units    = leave_units;
    o_to_sched.ev_clear_valid = ex_task && i_ex_kind == K_WAIT;
    o_to_sched.ev_clear_ctx   = i_ex_ctx;
    o_to_sched.ev_clear_mask  = i_ex_pending;
    o_to_sched.post_valid     = ex_task && i_ex_kind == K_POST;
    o_to_sched.post_ctx       = i_ex_rs1[CTX_W-1:0];
    o_to_sched.done_valid     = ex_task && i_ex_kind == K_DONE;
    o_to_sched.done_group     = i_group[i_ex_ctx];
    o_to_sched.rearm_valid    = ex_task && i_ex_kind == K_REARM;
    o_to_sched.rearm_group    = i_group[i_ex_ctx];
    o_to_sched.rearm_rel      = i_ex_rs1;
    o_to_sched.issue_valid    = i_job_send;
    o_to_sched.issue_ctx      = i_ex_ctx;
    o_to_sched.issue_unit     = unit_e'(i_ex_unit);
    o_to_sched.bp_hit         = leave_now && leave_bp;
    o_to_sched.bp_ctx         = i_id_ctx;
    o_to_sched.run_valid      = start_now;
    o_to_sched.run_ctx        = start_ctx;

    o_abort_req               = '0;
    if (fault_now && fault_cause != FC_EBREAK) begin
      o_abort_req.valid = 1'b1;
      o_abort_req.group = i_group[fault_ctx];
      o_abort_req.epoch = i_epoch[fault_ctx];
      o_abort_req.cause = AC_FAULT;
    end else if (ex_task && i_ex_kind == K_ABORT) begin
      o_abort_req.valid = 1'b1;
      o_abort_req.group = i_ex_rs1[GROUP_W-1:0];
      o_abort_req.epoch = i_epoch[i_ex_ctx];
      o_abort_req.cause = AC_SW;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_abort_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fault_now && ex_task && i_ex_kind == K_ABORT));
  a_leave_mask_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_to_sched.leave_valid && !(o_to_sched.leave_kind inside {LV_WAIT, LV_RETRY})
      |-> o_to_sched.leave_mask == '0);
  a_leave_units_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_to_sched.leave_valid && o_to_sched.leave_kind != LV_VWAIT |-> o_to_sched.leave_units == '0);

endmodule
