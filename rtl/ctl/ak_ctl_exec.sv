// =============================================================================
// ak_ctl_exec.sv : execute stage, job checks and divider
// =============================================================================

module ak_ctl_exec
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage contents and hold
    input ex_t                 i_ex,
    input mem_t                i_mem,
    input wb_t                 i_wb,
    input logic                i_front_hold,
    input logic  [NUM_CTX-1:0] i_gone,
    input kill_t               i_kill,

    // Instruction in ID
    input dec_t             i_id_dec,
    input logic [CTX_W-1:0] i_id_ctx,

    // Scheduler view and context state
    input sched2ctl_t                                                  i_from_sched,
    input logic       [NUM_CTX-1:0][         63:0]                     i_instret,
    input logic       [NUM_CTX-1:0][ NUM_SLOT-1:0][     2:0][XLEN-1:0] i_slot,
    input sdesc_t     [NUM_CTX-1:0][ NUM_DESC-1:0]                     i_desc,
    input logic       [NUM_CTX-1:0][NUM_PARAM-1:0][XLEN-1:0]           i_param,

    // Units and banks
    input  logic       [NUM_UNIT-1:0] i_job_ready,
    input  logic       [NUM_UNIT-1:0] i_unit_idle,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,
    output logic       [NUM_UNIT-1:0] o_job_valid,
    output job_t                      o_job,
    output own_op_t                   o_own_op,

    // Operands and addresses
    output logic    [  XLEN-1:0] o_rs1,
    output logic    [  XLEN-1:0] o_rs2,
    output logic    [  XLEN-1:0] o_link,
    output logic    [ADDR_W-1:0] o_addr,
    output logic    [  XLEN-1:0] o_target,
    output logic                 o_is_mem,
    output region_e              o_region,
    output logic    [       3:0] o_strobe,
    output logic    [  XLEN-1:0] o_store_data,

    // Outcome
    output logic                         o_fault,
    output fault_cause_e                 o_cause,
    output logic         [     XLEN-1:0] o_value,
    output logic                         o_retry,
    output logic                         o_wait_leave,
    output logic                         o_abort_own,
    output logic         [NUM_EVENT-1:0] o_pending,
    output logic                         o_go,
    output logic                         o_leave,
    output logic                         o_complete,
    output logic                         o_redirect,

    // Results and checks
    output logic [    XLEN-1:0]             o_result,
    output logic [         3:0][      33:0] o_mul_partial,
    output logic                            o_id_fast,
    output logic [NUM_DESC-1:0][BANK_W-1:0] o_ex_banks,
    output logic [NUM_DESC-1:0]             o_ex_bank_valid,
    output logic [  BANK_W-1:0]             o_own_bank,
    output logic                            o_job_send,

    // Divider
    output logic             o_div_busy,
    output logic [CTX_W-1:0] o_div_ctx,
    output logic [      4:0] o_div_rd,
    output logic [ XLEN-1:0] o_div_pc,
    output logic [ XLEN-1:0] o_div_insn,
    output logic [ XLEN-1:0] o_div_result,
    output logic             o_div_take
);

  // Divider status
  logic                                     div_busy;
  logic                                     div_done;
  logic         [    CTX_W-1:0]             div_ctx;
  logic         [          4:0]             div_rd;
  logic         [     XLEN-1:0]             div_pc;
  logic         [     XLEN-1:0]             div_insn;
  logic         [     XLEN-1:0]             div_result;
  logic                                     div_start;
  logic                                     div_blocked;
  logic                                     div_take;

  // Job and ownership checks
  logic                                     id_fast;
  logic         [ NUM_DESC-1:0][BANK_W-1:0] ex_banks;
  logic         [ NUM_DESC-1:0]             ex_bank_valid;
  logic         [   BANK_W-1:0]             own_bank;
  logic                                     job_twice;
  logic         [   BANK_W-1:0]             job_twice_bank;
  logic                                     job_owner_bad;
  logic         [   BANK_W-1:0]             job_owner_bank;
  logic                                     job_busy;
  logic                                     own_bad;
  logic                                     own_busy;
  logic                                     job_send;
  logic                                     own_send;

  // ===========================================================================
  // EX stage
  // ===========================================================================

  logic         [     XLEN-1:0]             ex_rs1;
  logic         [     XLEN-1:0]             ex_rs2;
  logic         [     XLEN-1:0]             ex_link;
  logic         [   ADDR_W-1:0]             ex_addr;
  logic         [     XLEN-1:0]             ex_target;
  logic                                     ex_taken;
  logic                                     ex_is_mem;
  region_e                                  ex_region;
  logic         [          3:0]             ex_strobe;
  logic         [     XLEN-1:0]             ex_store_data;
  logic                                     ex_fault;
  fault_cause_e                             ex_cause;
  logic         [     XLEN-1:0]             ex_value;
  logic                                     ex_retry;
  logic                                     ex_wait_leave;
  logic                                     ex_vwait_leave;
  logic                                     ex_abort_own;
  logic         [NUM_EVENT-1:0]             ex_pending;
  logic         [     XLEN-1:0]             ex_result;
  logic         [          3:0][      33:0] mul_partial;

  ak_ctl_ex u_ex (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ex            (i_ex),
      .i_mem           (i_mem),
      .i_wb            (i_wb),
      .i_pending       (i_from_sched.pending),
      .i_busy          (i_from_sched.busy),
      .i_group         (i_from_sched.group),
      .i_epoch         (i_from_sched.epoch),
      .i_now           (i_from_sched.now),
      .i_instret       (i_instret),
      .i_slot          (i_slot),
      .i_div_busy      (div_blocked),
      .i_job_twice     (job_twice),
      .i_job_twice_bank(job_twice_bank),
      .i_job_owner_bad (job_owner_bad),
      .i_job_owner_bank(job_owner_bank),
      .i_job_busy      (job_busy),
      .i_own_bad       (own_bad),
      .i_own_busy      (own_busy),
      .i_own_bank      (own_bank),
      .o_rs1           (ex_rs1),
      .o_rs2           (ex_rs2),
      .o_link          (ex_link),
      .o_addr          (ex_addr),
      .o_target        (ex_target),
      .o_taken         (ex_taken),
      .o_is_mem        (ex_is_mem),
      .o_region        (ex_region),
      .o_strobe        (ex_strobe),
      .o_store_data    (ex_store_data),
      .o_fault         (ex_fault),
      .o_cause         (ex_cause),
      .o_value         (ex_value),
      .o_retry         (ex_retry),
      .o_wait_leave    (ex_wait_leave),
      .o_vwait_leave   (ex_vwait_leave),
      .o_abort_own     (ex_abort_own),
      .o_pending       (ex_pending),
      .o_result        (ex_result),
      .o_mul_partial   (mul_partial)
  );

  // ===========================================================================
  // EX stage: job and ownership checks, fast start
  // ===========================================================================

  ak_ctl_issue u_issue (
      .i_id_dec        (i_id_dec),
      .i_id_ctx        (i_id_ctx),
      .i_ex            (i_ex),
      .i_ex_rs1        (ex_rs1),
      .i_ex_rs2        (ex_rs2),
      .i_mem           (i_mem),
      .i_job_send      (job_send),
      .i_own_send      (own_send),
      .i_desc          (i_desc),
      .i_param         (i_param),
      .i_group         (i_from_sched.group),
      .i_epoch         (i_from_sched.epoch),
      .i_armed         (i_from_sched.armed),
      .i_deadline      (i_from_sched.deadline),
      .i_bank_stat     (i_bank_stat),
      .i_job_ready     (i_job_ready),
      .i_unit_idle     (i_unit_idle),
      .o_id_fast       (id_fast),
      .o_ex_banks      (ex_banks),
      .o_ex_bank_valid (ex_bank_valid),
      .o_own_bank      (own_bank),
      .o_job_twice     (job_twice),
      .o_job_twice_bank(job_twice_bank),
      .o_job_owner_bad (job_owner_bad),
      .o_job_owner_bank(job_owner_bank),
      .o_job_busy      (job_busy),
      .o_own_bad       (own_bad),
      .o_own_busy      (own_busy),
      .o_job_valid     (o_job_valid),
      .o_job           (o_job),
      .o_own_op        (o_own_op)
  );

  // ===========================================================================
  // EX stage: outcome
  // ===========================================================================

  logic ex_go;
  logic ex_leave;
  logic ex_complete;
  logic ex_redirect;

  // Outputs stay idle in the reset cycle whatever the registers hold
  assign ex_go = i_rst_n && i_ex.valid && !i_front_hold && !i_gone[i_ex.ctx] &&
                 !(i_kill.valid && i_kill.groups[i_from_sched.group[i_ex.ctx]]);

  assign ex_leave = ex_go && (ex_fault || ex_retry || ex_wait_leave || ex_vwait_leave);
  assign ex_complete = ex_go && !ex_leave;
  assign ex_redirect = ex_complete && !i_ex.pseudo &&
                       ((i_ex.dec.kind == K_BRANCH && ex_taken) || i_ex.dec.kind == K_JAL ||
                        i_ex.dec.kind == K_JALR || i_ex.dec.kind == K_LOOP);

  // ===========================================================================
  // Divider and multiplier
  // ===========================================================================

  assign div_start = ex_complete && !i_ex.pseudo && i_ex.dec.kind == K_DIV;

  ak_ctl_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_start),
      .i_op      (div_op_e'(i_ex.dec.funct3[1:0])),
      .i_dividend(ex_rs1),
      .i_divisor (ex_rs2),
      .i_ctx     (i_ex.ctx),
      .i_rd      (i_ex.dec.rd),
      .i_pc      (i_ex.pc),
      .i_insn    (i_ex.insn),
      .i_request (ex_go && !i_ex.pseudo && i_ex.dec.kind == K_DIV),
      .o_blocked (div_blocked),
      .i_cancel  (i_gone),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_ctx     (div_ctx),
      .o_rd      (div_rd),
      .o_pc      (div_pc),
      .o_insn    (div_insn),
      .o_result  (div_result),
      .i_take    (div_take)
  );

  // The quotient takes the EX slot of the instruction in ID for one cycle and
  // then flows to WB like an ALU result, so forwarding and the trace see it.
  assign div_take = div_done && !i_front_hold && !i_gone[div_ctx];

  // ===========================================================================
  // Jobs and ownership operations
  // ===========================================================================

  logic ex_killed_group;

  assign ex_killed_group = i_kill.valid && i_kill.groups[i_from_sched.group[i_ex.ctx]];
  assign job_send = ex_complete && !i_ex.pseudo && i_ex.dec.kind == K_ISSUE && !ex_killed_group;
  assign own_send = ex_complete && !i_ex.pseudo && i_ex.dec.kind == K_OWN && !ex_killed_group;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_rs1 = ex_rs1;
  assign o_rs2 = ex_rs2;
  assign o_link = ex_link;
  assign o_addr = ex_addr;
  assign o_target = ex_target;
  assign o_is_mem = ex_is_mem;
  assign o_region = ex_region;
  assign o_strobe = ex_strobe;
  assign o_store_data = ex_store_data;
  assign o_fault = ex_fault;
  assign o_cause = ex_cause;
  assign o_value = ex_value;
  assign o_retry = ex_retry;
  assign o_wait_leave = ex_wait_leave;
  assign o_abort_own = ex_abort_own;
  assign o_pending = ex_pending;
  assign o_go = ex_go;
  assign o_leave = ex_leave;
  assign o_complete = ex_complete;
  assign o_redirect = ex_redirect;
  assign o_result = ex_result;
  assign o_mul_partial = mul_partial;
  assign o_id_fast = id_fast;
  assign o_ex_banks = ex_banks;
  assign o_ex_bank_valid = ex_bank_valid;
  assign o_own_bank = own_bank;
  assign o_job_send = job_send;
  assign o_div_busy = div_busy;
  assign o_div_ctx = div_ctx;
  assign o_div_rd = div_rd;
  assign o_div_pc = div_pc;
  assign o_div_insn = div_insn;
  assign o_div_result = div_result;
  assign o_div_take = div_take;

  // The scheduler record is passed whole, and only some fields are needed here
  logic unused_sched_fields;

  assign unused_sched_fields = ^{i_from_sched.run_first, i_from_sched.pick1_valid,
                                 i_from_sched.pick1_ctx, i_from_sched.pick2_valid,
                                 i_from_sched.pick2_ctx, i_from_sched.ready, i_from_sched.park,
                                 i_from_sched.restart, i_from_sched.restart_pc,
                                 i_from_sched.restart_sp, i_from_sched.halt_req, i_from_sched.step};

endmodule
