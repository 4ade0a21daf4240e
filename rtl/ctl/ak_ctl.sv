// =============================================================================
// ak_ctl.sv : RV32IMC controller with eight hardware contexts
// =============================================================================

module ak_ctl
  import ak_pkg::*;
  import ak_ctl_pkg::*;
#(
    parameter logic [NUM_UNIT-1:0] UNITS_BUILT = 6'b000001
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,

    // Scheduler
    output ctl2sched_t               o_to_sched,
    input  sched2ctl_t               i_from_sched,
    output abort_req_t               o_abort_req,
    output fault_rec_t [NUM_CTX-1:0] o_fault_rec,
    input  kill_t                    i_kill,
    output logic                     o_kill_ack,

    // Completions
    input logic i_cpl_valid,
    input cpl_t i_cpl,

    // Job issue
    output logic [NUM_UNIT-1:0] o_job_valid,
    output job_t                o_job,
    input  logic [NUM_UNIT-1:0] i_job_ready,
    input  logic [NUM_UNIT-1:0] i_unit_idle,

    // Bank ownership and status
    output own_op_t                   o_own_op,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Scalar bank access
    output scalar_req_t o_scalar_req,
    input  scalar_rsp_t i_scalar_rsp,

    // Register window
    output bus_req_t o_reg_req,
    input  bus_rsp_t i_reg_rsp,

    // Debug access to ITCM and DTCM
    input  bus_req_t i_dbg_req,
    output bus_rsp_t o_dbg_rsp,

    // Run control and trace
    input  bp_cfg_t i_bp_cfg,
    output retire_t o_retire
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Per-context state
  logic       [NUM_CTX-1:0][     XLEN-1:0]                     pc_save_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           loop_start_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           loop_end_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0]                     loop_more;
  sdesc_t     [NUM_CTX-1:0][ NUM_DESC-1:0]                     desc_r;
  logic       [NUM_CTX-1:0][NUM_PARAM-1:0][XLEN-1:0]           param_r;
  logic       [NUM_CTX-1:0][ NUM_SLOT-1:0][     2:0][XLEN-1:0] slot_r;
  fault_rec_t [NUM_CTX-1:0]                                    fault_r;
  logic       [NUM_CTX-1:0][         63:0]                     instret_r;
  logic       [NUM_CTX-1:0]                                    bp_skip_r;

  // Running context, registered in ak_ctl_fetch
  logic                                                        run_valid_r;
  logic       [  CTX_W-1:0]                                    run_ctx_r;

  // ID stage, registered in ak_ctl_fetch
  logic                                                        id_valid_r;
  logic       [  CTX_W-1:0]                                    id_ctx_r;
  logic       [   XLEN-1:0]                                    id_pc_r;

  // Later stages
  ex_t                                                         ex_r;
  mem_t                                                        mem_r;
  wb_t                                                         wb_r;

  // Scheduler inputs
  logic       [NUM_CTX-1:0]                                    park;
  logic       [NUM_CTX-1:0]                                    restart;
  logic       [NUM_CTX-1:0]                                    gone;

  assign park    = i_from_sched.park;
  assign restart = i_from_sched.restart;
  assign gone    = park | restart;

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic              fetch_en;
  logic [      11:0] fetch_word;
  logic [      63:0] fetch_data;
  logic              itcm_steal;
  logic              dtcm_en;
  logic              dtcm_we;
  logic [TCM_AW-1:0] dtcm_row;
  logic [  XLEN-1:0] dtcm_wdata;
  logic [  XLEN-1:0] dtcm_rdata;
  logic              dtcm_force;
  logic              mem_rmw;

  assign mem_rmw = mem_r.valid && mem_r.kind == M_RMW;

  ak_ctl_tcm u_tcm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetch_en     (fetch_en),
      .i_fetch_pc     (fetch_word),
      .o_fetch_data   (fetch_data),
      .o_itcm_steal   (itcm_steal),
      .i_dtcm_en      (dtcm_en),
      .i_dtcm_we      (dtcm_we),
      .i_dtcm_row     (dtcm_row),
      .i_dtcm_wdata   (dtcm_wdata),
      .o_dtcm_rdata   (dtcm_rdata),
      .i_dtcm_rmw_next(mem_rmw),
      .o_dtcm_force   (dtcm_force),
      .i_dbg_req      (i_dbg_req),
      .o_dbg_rsp      (o_dbg_rsp)
  );

  // ===========================================================================
  // Hold and squash
  // ===========================================================================

  // IF, ID and EX hold together. Every term is taken from registers so that
  // the fetch address does not wait for the EX adders. MEM's terms come from
  // ak_ctl_mem.
  logic mem_wait;
  logic mem_evt;
  logic mem_evt_retry;
  logic mem_dead;
  logic dtcm_clash;
  logic front_hold;

  assign dtcm_clash = mem_rmw && ex_r.valid &&
                      (ex_r.dec.kind == K_LOAD || ex_r.dec.kind == K_STORE);
  assign front_hold = mem_wait || mem_evt || dtcm_clash || dtcm_force;

  // ===========================================================================
  // ID stage
  // ===========================================================================

  dec_t                                     id_dec;
  logic                                     id_compressed;
  logic         [     XLEN-1:0]             id_insn;
  logic         [     XLEN-1:0]             id_next_pc;
  logic                                     id_take1;
  logic                                     id_take0;
  logic         [     XLEN-1:0]             id_rs1_val;
  logic         [     XLEN-1:0]             id_rs2_val;
  logic                                     id_fault;
  logic                                     id_late_risk;
  logic                                     id_stall;
  logic                                     bp_match;
  logic                                     id_halt_req;
  logic                                     id_is_yield;

  // Execute stage
  logic         [     XLEN-1:0]             ex_rs1;
  logic         [     XLEN-1:0]             ex_rs2;
  logic         [     XLEN-1:0]             ex_link;
  logic         [   ADDR_W-1:0]             ex_addr;
  logic         [     XLEN-1:0]             ex_target;
  logic                                     ex_is_mem;
  region_e                                  ex_region;
  logic         [          3:0]             ex_strobe;
  logic         [     XLEN-1:0]             ex_store_data;
  logic                                     ex_fault;
  fault_cause_e                             ex_cause;
  logic         [     XLEN-1:0]             ex_value;
  logic                                     ex_retry;
  logic                                     ex_wait_leave;
  logic                                     ex_abort_own;
  logic         [NUM_EVENT-1:0]             ex_pending;
  logic                                     ex_go;
  logic                                     ex_leave;
  logic                                     ex_complete;
  logic                                     ex_redirect;
  logic         [     XLEN-1:0]             ex_result;
  logic         [          3:0][      33:0] mul_partial;
  logic                                     id_fast;
  logic         [ NUM_DESC-1:0][BANK_W-1:0] ex_banks;
  logic         [ NUM_DESC-1:0]             ex_bank_valid;
  logic         [   BANK_W-1:0]             own_bank;
  logic                                     job_send;
  logic                                     div_busy;
  logic         [    CTX_W-1:0]             div_ctx;
  logic         [          4:0]             div_rd;
  logic         [     XLEN-1:0]             div_pc;
  logic         [     XLEN-1:0]             div_insn;
  logic         [     XLEN-1:0]             div_result;
  logic                                     div_take;

  // ===========================================================================
  // EX stage and divider
  // ===========================================================================

  ak_ctl_exec u_exec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ex           (ex_r),
      .i_mem          (mem_r),
      .i_wb           (wb_r),
      .i_front_hold   (front_hold),
      .i_gone         (gone),
      .i_kill         (i_kill),
      .i_id_dec       (id_dec),
      .i_id_ctx       (id_ctx_r),
      .i_from_sched   (i_from_sched),
      .i_instret      (instret_r),
      .i_slot         (slot_r),
      .i_desc         (desc_r),
      .i_param        (param_r),
      .i_job_ready    (i_job_ready),
      .i_unit_idle    (i_unit_idle),
      .i_bank_stat    (i_bank_stat),
      .o_job_valid    (o_job_valid),
      .o_job          (o_job),
      .o_own_op       (o_own_op),
      .o_rs1          (ex_rs1),
      .o_rs2          (ex_rs2),
      .o_link         (ex_link),
      .o_addr         (ex_addr),
      .o_target       (ex_target),
      .o_is_mem       (ex_is_mem),
      .o_region       (ex_region),
      .o_strobe       (ex_strobe),
      .o_store_data   (ex_store_data),
      .o_fault        (ex_fault),
      .o_cause        (ex_cause),
      .o_value        (ex_value),
      .o_retry        (ex_retry),
      .o_wait_leave   (ex_wait_leave),
      .o_abort_own    (ex_abort_own),
      .o_pending      (ex_pending),
      .o_go           (ex_go),
      .o_leave        (ex_leave),
      .o_complete     (ex_complete),
      .o_redirect     (ex_redirect),
      .o_result       (ex_result),
      .o_mul_partial  (mul_partial),
      .o_id_fast      (id_fast),
      .o_ex_banks     (ex_banks),
      .o_ex_bank_valid(ex_bank_valid),
      .o_own_bank     (own_bank),
      .o_job_send     (job_send),
      .o_div_busy     (div_busy),
      .o_div_ctx      (div_ctx),
      .o_div_rd       (div_rd),
      .o_div_pc       (div_pc),
      .o_div_insn     (div_insn),
      .o_div_result   (div_result),
      .o_div_take     (div_take)
  );

  // ===========================================================================
  // MEM stage
  // ===========================================================================

  logic            ex_dtcm;
  logic            bus_enter;
  logic            mem_advance;
  logic [XLEN-1:0] mem_value;
  logic [XLEN-1:0] mem_strobe_mask;

  assign ex_dtcm   = ex_complete && ex_is_mem && ex_region == RG_DTCM;
  assign bus_enter = ex_complete && !ex_r.pseudo && ex_is_mem && ex_region != RG_DTCM;

  ak_ctl_mem u_mem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mem         (mem_r),
      .i_group       (i_from_sched.group),
      .i_gone        (gone),
      .i_bus_enter   (bus_enter),
      .i_ex_dtcm     (ex_dtcm),
      .i_ex_dtcm_we  (ex_r.dec.kind == K_STORE && ex_r.dec.funct3[1:0] == 2'b10),
      .i_ex_dtcm_row (ex_addr[12:2]),
      .i_ex_dtcm_data(ex_rs2),
      .o_dtcm_en     (dtcm_en),
      .o_dtcm_we     (dtcm_we),
      .o_dtcm_row    (dtcm_row),
      .o_dtcm_wdata  (dtcm_wdata),
      .i_dtcm_rdata  (dtcm_rdata),
      .o_scalar_req  (o_scalar_req),
      .i_scalar_rsp  (i_scalar_rsp),
      .o_reg_req     (o_reg_req),
      .i_reg_rsp     (i_reg_rsp),
      .o_mem_wait    (mem_wait),
      .o_mem_evt     (mem_evt),
      .o_mem_retry   (mem_evt_retry),
      .o_mem_dead    (mem_dead),
      .o_value       (mem_value),
      .o_strobe_mask (mem_strobe_mask)
  );

  assign mem_advance = mem_r.valid && !mem_wait && !mem_evt;

  // ===========================================================================
  // Leaving and switching
  // ===========================================================================

  logic                     leave_now;
  logic         [ XLEN-1:0] leave_pc;
  logic                     id_halt_now;
  logic                     id_advance;
  logic                     drop_running;
  logic                     need_pick;
  logic                     start_now;
  logic         [CTX_W-1:0] start_ctx;
  logic                     fault_now;
  logic         [CTX_W-1:0] fault_ctx;
  fault_cause_e             fault_cause;
  logic         [ XLEN-1:0] fault_pc;
  logic         [ XLEN-1:0] fault_value;

  ak_ctl_leave u_leave (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run_valid    (run_valid_r),
      .i_run_ctx      (run_ctx_r),
      .i_gone         (gone),
      .i_run_first    (i_from_sched.run_first),
      .i_pick1_valid  (i_from_sched.pick1_valid),
      .i_pick1_ctx    (i_from_sched.pick1_ctx),
      .i_pick2_valid  (i_from_sched.pick2_valid),
      .i_pick2_ctx    (i_from_sched.pick2_ctx),
      .i_ready        (i_from_sched.ready),
      .i_id_valid     (id_valid_r),
      .i_id_pc        (id_pc_r),
      .i_id_next_pc   (id_next_pc),
      .i_id_halt_req  (id_halt_req),
      .i_id_is_yield  (id_is_yield),
      .i_id_stall     (id_stall),
      .i_id_late_risk (id_late_risk),
      .i_bp_match     (bp_match),
      .i_bp_skip      (bp_skip_r[id_ctx_r]),
      .i_front_hold   (front_hold),
      .i_div_take     (div_take),
      .i_ex_go        (ex_go),
      .i_ex_pseudo    (ex_r.pseudo),
      .i_ex_complete  (ex_complete),
      .i_ex_leave     (ex_leave),
      .i_ex_redirect  (ex_redirect),
      .i_ex_abort_own (ex_abort_own),
      .i_ex_fault     (ex_fault),
      .i_ex_retry     (ex_retry),
      .i_ex_wait_leave(ex_wait_leave),
      .i_ex_ctx       (ex_r.ctx),
      .i_ex_pc        (ex_r.pc),
      .i_ex_link      (ex_link),
      .i_ex_rs1       (ex_rs1),
      .i_ex_cause     (ex_cause),
      .i_ex_value     (ex_value),
      .i_ex_kind      (ex_r.dec.kind),
      .i_ex_unit      (ex_r.dec.funct3),
      .i_ex_pending   (ex_pending),
      .i_job_send     (job_send),
      .i_id_ctx       (id_ctx_r),
      .i_group        (i_from_sched.group),
      .i_epoch        (i_from_sched.epoch),
      .i_mem_evt      (mem_evt),
      .i_mem_evt_retry(mem_evt_retry),
      .i_mem_ctx      (mem_r.ctx),
      .i_mem_pc       (mem_r.pc),
      .i_mem_bus_reg  (mem_r.bus_reg),
      .i_mem_addr     (mem_r.addr),
      .o_drop_running (drop_running),
      .o_id_advance   (id_advance),
      .o_id_halt_now  (id_halt_now),
      .o_leave_now    (leave_now),
      .o_leave_pc     (leave_pc),
      .o_need_pick    (need_pick),
      .o_start_now    (start_now),
      .o_start_ctx    (start_ctx),
      .o_fault_now    (fault_now),
      .o_fault_ctx    (fault_ctx),
      .o_fault_cause  (fault_cause),
      .o_fault_pc     (fault_pc),
      .o_fault_value  (fault_value),
      .o_to_sched     (o_to_sched),
      .o_abort_req    (o_abort_req)
  );

  // ===========================================================================
  // Fetch and ID
  // ===========================================================================

  ak_ctl_fetch #(
      .UNITS_BUILT(UNITS_BUILT)
  ) u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_fetch_en     (fetch_en),
      .o_fetch_word   (fetch_word),
      .i_fetch_data   (fetch_data),
      .i_itcm_steal   (itcm_steal),
      .i_need_pick    (need_pick),
      .i_start_now    (start_now),
      .i_start_ctx    (start_ctx),
      .i_leave_now    (leave_now),
      .i_drop_running (drop_running),
      .i_restart      (restart),
      .i_restart_pc   (i_from_sched.restart_pc),
      .i_restart_sp   (i_from_sched.restart_sp),
      .i_wb           (wb_r),
      .i_pc_save      (pc_save_r),
      .o_run_valid    (run_valid_r),
      .o_run_ctx      (run_ctx_r),
      .i_loop_start   (loop_start_r),
      .i_loop_end     (loop_end_r),
      .i_loop_more    (loop_more),
      .i_front_hold   (front_hold),
      .i_id_advance   (id_advance),
      .i_ex_redirect  (ex_redirect),
      .i_ex_target    (ex_target),
      .i_ex           (ex_r),
      .i_mem          (mem_r),
      .i_div_busy     (div_busy),
      .i_div_ctx      (div_ctx),
      .i_div_rd       (div_rd),
      .i_div_take     (div_take),
      .i_bp_cfg       (i_bp_cfg),
      .i_halt_req     (i_from_sched.halt_req),
      .i_step         (i_from_sched.step),
      .i_bp_skip      (bp_skip_r),
      .o_id_valid     (id_valid_r),
      .o_id_ctx       (id_ctx_r),
      .o_id_pc        (id_pc_r),
      .o_id_insn      (id_insn),
      .o_id_dec       (id_dec),
      .o_id_rs1_val   (id_rs1_val),
      .o_id_rs2_val   (id_rs2_val),
      .o_id_compressed(id_compressed),
      .o_id_fault     (id_fault),
      .o_id_take1     (id_take1),
      .o_id_take0     (id_take0),
      .o_id_next_pc   (id_next_pc),
      .o_id_halt_req  (id_halt_req),
      .o_id_is_yield  (id_is_yield),
      .o_id_stall     (id_stall),
      .o_id_late_risk (id_late_risk),
      .o_bp_match     (bp_match)
  );

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  ak_ctl_stages u_stages (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_front_hold     (front_hold),
      .i_gone           (gone),
      .i_restart        (restart),
      .i_div_take       (div_take),
      .i_div_ctx        (div_ctx),
      .i_div_pc         (div_pc),
      .i_div_insn       (div_insn),
      .i_div_result     (div_result),
      .i_div_rd         (div_rd),
      .i_id_advance     (id_advance),
      .i_id_ctx         (id_ctx_r),
      .i_id_pc          (id_pc_r),
      .i_id_insn        (id_insn),
      .i_id_compressed  (id_compressed),
      .i_id_fault       (id_fault),
      .i_id_dec         (id_dec),
      .i_id_rs1_val     (id_rs1_val),
      .i_id_rs2_val     (id_rs2_val),
      .i_id_fast        (id_fast),
      .i_id_take1       (id_take1),
      .i_id_take0       (id_take0),
      .i_ex_complete    (ex_complete),
      .i_ex_rs1         (ex_rs1),
      .i_ex_rs2         (ex_rs2),
      .i_ex_result      (ex_result),
      .i_ex_addr        (ex_addr),
      .i_ex_strobe      (ex_strobe),
      .i_ex_store_data  (ex_store_data),
      .i_ex_is_mem      (ex_is_mem),
      .i_ex_region      (ex_region),
      .i_mul_partial    (mul_partial),
      .i_ex_banks       (ex_banks),
      .i_ex_bank_valid  (ex_bank_valid),
      .i_own_bank       (own_bank),
      .i_mem_advance    (mem_advance),
      .i_mem_evt        (mem_evt),
      .i_mem_dead       (mem_dead),
      .i_mem_value      (mem_value),
      .i_mem_strobe_mask(mem_strobe_mask),
      .i_kill           (i_kill),
      .i_group          (i_from_sched.group),
      .o_kill_ack       (o_kill_ack),
      .o_retire         (o_retire),
      .o_ex             (ex_r),
      .o_mem            (mem_r),
      .o_wb             (wb_r)
  );

  // ===========================================================================
  // Per-context state
  // ===========================================================================

  logic ex_setup;
  logic undo_ex;
  logic undo_mem;

  assign ex_setup = ex_complete && !ex_r.pseudo;
  assign undo_ex  = ex_r.valid && !ex_r.pseudo && ex_r.loop_dec &&
                    (ex_leave || (mem_evt && mem_r.ctx == ex_r.ctx));
  assign undo_mem = mem_evt && mem_r.loop_dec;

  ak_ctl_ctx u_ctx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_restart         (restart),
      .i_restart_pc      (i_from_sched.restart_pc),
      .i_leave           (leave_now),
      .i_leave_ctx       (run_ctx_r),
      .i_leave_pc        (leave_pc),
      .i_loop_set        (ex_setup && ex_r.dec.kind == K_LOOP),
      .i_loop_ctx        (ex_r.ctx),
      .i_loop_level      (ex_r.dec.funct3[0]),
      .i_loop_start      (ex_link),
      .i_loop_end        (ex_r.pc + ex_r.dec.imm),
      .i_loop_count      (ex_rs1),
      .i_back            (id_advance && (id_take1 || id_take0)),
      .i_back_ctx        (id_ctx_r),
      .i_back_level      (id_take1),
      .i_undo_ex         (undo_ex),
      .i_undo_ex_ctx     (ex_r.ctx),
      .i_undo_ex_level   (ex_r.loop_level),
      .i_undo_mem        (undo_mem),
      .i_undo_mem_ctx    (mem_r.ctx),
      .i_undo_mem_level  (mem_r.loop_level),
      .i_desc_we         (ex_setup && ex_r.dec.kind == K_SETDESC),
      .i_param_we        (ex_setup && ex_r.dec.kind == K_SETPARAM),
      .i_setup_ctx       (ex_r.ctx),
      .i_setup_index     (ex_r.dec.funct7[1:0]),
      .i_setup_word0     (ex_rs1),
      .i_setup_word1     (ex_rs2[27:0]),
      .i_cpl_valid       (i_cpl_valid),
      .i_cpl             (i_cpl),
      .i_slot_clear      (ex_setup && ex_r.dec.kind == K_VRES && ex_r.dec.funct7[4]),
      .i_slot_clear_ctx  (ex_r.ctx),
      .i_slot_clear_index(ex_r.dec.funct7[1:0]),
      .i_fault           (fault_now),
      .i_fault_ctx       (fault_ctx),
      .i_fault_rec       ('{cause: fault_cause, pc: fault_pc, value: fault_value}),
      .i_count_up        (ex_setup),
      .i_count_up_ctx    (ex_r.ctx),
      .i_count_down      (mem_evt),
      .i_count_down_ctx  (mem_r.ctx),
      .i_skip_set        (id_halt_now),
      .i_skip_clear      (id_advance),
      .i_skip_ctx        (id_ctx_r),
      .o_pc_save         (pc_save_r),
      .o_loop_start      (loop_start_r),
      .o_loop_end        (loop_end_r),
      .o_loop_more       (loop_more),
      .o_desc            (desc_r),
      .o_param           (param_r),
      .o_slot            (slot_r),
      .o_fault_rec       (fault_r),
      .o_instret         (instret_r),
      .o_bp_skip         (bp_skip_r)
  );

  assign o_fault_rec = fault_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_job_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_job_valid));
  a_job_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_job_valid & ~UNITS_BUILT) == '0);
  a_id_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    id_valid_r |-> run_valid_r && id_ctx_r == run_ctx_r);
  a_mem_evt_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mem_evt |-> run_valid_r && mem_r.ctx == run_ctx_r);
  a_leave_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_now |-> run_valid_r);
  a_start_not_leaver :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now && leave_now |-> start_ctx != run_ctx_r);
  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid [* KILL_UNIT_MAX] |-> o_kill_ack);
  a_restart_mem_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mem_r.valid && mem_r.kind == M_BUS |-> !restart[mem_r.ctx] || mem_dead);

endmodule
