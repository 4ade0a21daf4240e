// =============================================================================
// ak_ctl_fetch.sv : fetch, ID stage, hazards and run control
// =============================================================================

module ak_ctl_fetch
  import ak_pkg::*;
  import ak_ctl_pkg::*;
#(
    parameter logic [NUM_UNIT-1:0] UNITS_BUILT = 6'b000001
) (
    input logic i_clk,
    input logic i_rst_n,

    // ITCM
    output logic        o_fetch_en,
    output logic [11:0] o_fetch_word,
    input  logic [63:0] i_fetch_data,
    input  logic        i_itcm_steal,

    // Running context and switches
    input  logic                         i_need_pick,
    input  logic                         i_start_now,
    input  logic [  CTX_W-1:0]           i_start_ctx,
    input  logic                         i_leave_now,
    input  logic                         i_drop_running,
    input  logic [NUM_CTX-1:0]           i_restart,
    input  logic [NUM_CTX-1:0][XLEN-1:0] i_restart_pc,
    input  logic [NUM_CTX-1:0][XLEN-1:0] i_restart_sp,
    input  logic [NUM_CTX-1:0][XLEN-1:0] i_pc_save,
    output logic                         o_run_valid,
    output logic [  CTX_W-1:0]           o_run_ctx,

    // Hardware loops
    input logic [NUM_CTX-1:0][NUM_LOOP-1:0][XLEN-1:0] i_loop_start,
    input logic [NUM_CTX-1:0][NUM_LOOP-1:0][XLEN-1:0] i_loop_end,
    input logic [NUM_CTX-1:0][NUM_LOOP-1:0]           i_loop_more,

    // Later stages
    input logic             i_front_hold,
    input logic             i_id_advance,
    input logic             i_ex_redirect,
    input logic [ XLEN-1:0] i_ex_target,
    input ex_t              i_ex,
    input mem_t             i_mem,
    input wb_t              i_wb,
    input logic             i_div_busy,
    input logic [CTX_W-1:0] i_div_ctx,
    input logic [      4:0] i_div_rd,
    input logic             i_div_take,

    // Run control
    input bp_cfg_t               i_bp_cfg,
    input logic    [NUM_CTX-1:0] i_halt_req,
    input logic    [NUM_CTX-1:0] i_step,
    input logic    [NUM_CTX-1:0] i_bp_skip,

    // Instruction in ID
    output logic             o_id_valid,
    output logic [CTX_W-1:0] o_id_ctx,
    output logic [ XLEN-1:0] o_id_pc,
    output logic [ XLEN-1:0] o_id_insn,
    output dec_t             o_id_dec,
    output logic [ XLEN-1:0] o_id_rs1_val,
    output logic [ XLEN-1:0] o_id_rs2_val,
    output logic             o_id_compressed,
    output logic             o_id_fault,
    output logic             o_id_take1,
    output logic             o_id_take0,
    output logic [ XLEN-1:0] o_id_next_pc,
    output logic             o_id_halt_req,
    output logic             o_id_is_yield,
    output logic             o_id_stall,
    output logic             o_id_late_risk,
    output logic             o_bp_match
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                run_valid_r;
  logic [   CTX_W-1:0] run_ctx_r;
  logic                redir_valid_r;
  logic [    XLEN-1:0] redir_pc_r;
  logic                step_done_r;
  logic                id_valid_r;
  logic [   CTX_W-1:0] id_ctx_r;
  logic [    XLEN-1:0] id_pc_r;
  logic [NUM_LOOP-1:0] id_at_end_r;
  logic                id_fetch_fault_r;
  logic                id_bp_r;
  logic                fetch_en;
  logic [    XLEN-1:0] fetch_pc;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [        31:0] id_raw;
  dec_t                id_dec;
  logic                id_compressed;
  logic [    XLEN-1:0] id_seq_pc;
  logic [    XLEN-1:0] id_next_pc;
  logic                id_take1;
  logic                id_take0;
  logic                id_fault;

  // An instruction that starts in the first word never reaches bits 63:48
  logic                unused_fetch_top;

  assign unused_fetch_top = ^i_fetch_data[63:48];
  assign id_raw           = id_pc_r[1] ? i_fetch_data[47:16] : i_fetch_data[31:0];

  ak_ctl_decode #(
      .UNITS_BUILT(UNITS_BUILT)
  ) u_decode (
      .i_insn      (id_raw),
      .o_dec       (id_dec),
      .o_compressed(id_compressed)
  );

  assign id_seq_pc = id_pc_r + (id_compressed ? 32'd2 : 32'd4);

  // A 32-bit instruction in the last halfword of ITCM would wrap
  assign id_fault = id_fetch_fault_r || (!id_compressed && id_pc_r[13:1] == 13'h1FFF);

  // Loop back edge, level 1 first
  assign id_take1 = id_at_end_r[1] && i_loop_more[id_ctx_r][1];
  assign id_take0 = !id_take1 && id_at_end_r[0] && i_loop_more[id_ctx_r][0];
  assign id_next_pc = id_take1 ? i_loop_start[id_ctx_r][1] :
                      id_take0 ? i_loop_start[id_ctx_r][0] : id_seq_pc;

  // ===========================================================================
  // Register file
  // ===========================================================================

  ak_ctl_regfile u_regfile (
      .i_clk       (i_clk),
      .i_rd_ctx    (id_ctx_r),
      .i_rs1       (id_dec.rs1),
      .i_rs2       (id_dec.rs2),
      .o_rs1_val   (o_id_rs1_val),
      .o_rs2_val   (o_id_rs2_val),
      .i_we        (i_wb.valid && i_wb.rd_we),
      .i_wr_ctx    (i_wb.ctx),
      .i_rd        (i_wb.rd),
      .i_wdata     (i_wb.value),
      .i_restart   (i_restart),
      .i_restart_sp(i_restart_sp)
  );

  // ===========================================================================
  // Hazards
  // ===========================================================================

  // Data hazards. Loads and multiplies forward from WB only.
  logic id_reads       [32];
  logic id_late_hazard;
  logic id_div_hazard;
  logic id_mul_hazard;
  logic id_late_risk;
  logic id_stall;

  always_comb begin
    for (int r = 0; r < 32; r++) begin
      id_reads[r] = r != 0 && ((id_dec.use_rs1 && id_dec.rs1 == 5'(r)) ||
                               (id_dec.use_rs2 && id_dec.rs2 == 5'(r)));
    end
  end

  // A divide in EX has not yet reached the divider's scoreboard
  assign id_late_hazard = i_ex.valid && !i_ex.pseudo && i_ex.ctx == id_ctx_r && i_ex.dec.rd_we &&
                          (((i_ex.dec.kind == K_LOAD || i_ex.dec.kind == K_MUL ||
                             i_ex.dec.kind == K_DIV) && id_reads[i_ex.dec.rd]) ||
                           (i_ex.dec.kind == K_DIV && id_dec.rd_we && id_dec.rd == i_ex.dec.rd));

  assign id_div_hazard = (i_div_busy && i_div_ctx == id_ctx_r &&
                          (id_reads[i_div_rd] ||
                           (id_dec.rd_we && id_dec.rd == i_div_rd) ||
                           id_dec.kind == K_DIV)) ||
                         (id_dec.kind == K_DIV && i_ex.valid && !i_ex.pseudo &&
                          i_ex.ctx == id_ctx_r && i_ex.dec.kind == K_DIV);

  // A multiply takes no forwarded operand, so it waits until every older
  // producer of its operands, a returned quotient included, is in WB
  assign id_mul_hazard = id_dec.kind == K_MUL &&
                         ((i_ex.valid && i_ex.ctx == id_ctx_r && i_ex.dec.rd_we &&
                           id_reads[i_ex.dec.rd]) ||
                          (i_mem.valid && i_mem.ctx == id_ctx_r && i_mem.rd_we &&
                           id_reads[i_mem.rd]));

  // An older load or store of this context may still retry or fault in MEM
  assign id_late_risk = (i_ex.valid && !i_ex.pseudo && i_ex.ctx == id_ctx_r &&
                         (i_ex.dec.kind == K_LOAD || i_ex.dec.kind == K_STORE)) ||
                        (i_mem.valid && i_mem.ctx == id_ctx_r && i_mem.kind == M_BUS);

  // ===========================================================================
  // Run control
  // ===========================================================================

  // Breakpoints are compared with the fetch address and registered with the
  // instruction, to keep the comparators off the ID decisions
  logic bp_match;
  logic bp_fetch;
  logic id_halt_req;
  logic id_is_yield;

  always_comb begin
    bp_fetch = 1'b0;
    for (int k = 0; k < NUM_BP; k++) begin
      if (i_bp_cfg.enable[k] && i_bp_cfg.pc[k] == fetch_pc &&
          (!i_bp_cfg.ctx_match[k] || i_bp_cfg.ctx[k] == run_ctx_r)) begin
        bp_fetch = 1'b1;
      end
    end
  end

  assign bp_match = id_bp_r;

  assign id_halt_req = i_halt_req[id_ctx_r] ||
                       (i_step[id_ctx_r] && step_done_r) ||
                       (bp_match && !i_bp_skip[id_ctx_r]);
  assign id_is_yield = id_dec.kind == K_YIELD && !id_fault;

  assign id_stall = id_late_hazard || id_div_hazard || id_mul_hazard ||
                    ((id_halt_req || id_is_yield) && id_late_risk);

  // ===========================================================================
  // Fetch
  // ===========================================================================

  logic squash_fetch;

  // The fetch address ignores squashes from EX and MEM, which discard the
  // fetched word anyway, to keep the EX checks off the RAM address path.
  logic fetch_next;

  assign fetch_next   = id_valid_r && !i_front_hold && !id_halt_req && !id_stall && !i_div_take;
  assign squash_fetch = i_leave_now || i_drop_running || i_ex_redirect;
  assign fetch_en     = run_valid_r && (redir_valid_r || id_valid_r);
  assign fetch_pc     = redir_valid_r ? redir_pc_r : (fetch_next ? id_next_pc : id_pc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r   <= 1'b0;
      run_ctx_r     <= '0;
      redir_valid_r <= 1'b0;
      redir_pc_r    <= '0;
      id_valid_r    <= 1'b0;
      step_done_r   <= 1'b0;
    end else begin
      id_valid_r <= fetch_en && !i_itcm_steal && !squash_fetch;
      if (i_need_pick) begin
        run_valid_r <= i_start_now;
        run_ctx_r <= i_start_now ? i_start_ctx : run_ctx_r;
        redir_valid_r <= i_start_now;
        redir_pc_r <= i_restart[i_start_ctx] ? i_restart_pc[i_start_ctx] : i_pc_save[i_start_ctx];
      end else if (i_ex_redirect) begin
        redir_valid_r <= 1'b1;
        redir_pc_r    <= i_ex_target;
      end else if (fetch_en && i_itcm_steal) begin
        redir_valid_r <= 1'b1;
        redir_pc_r    <= fetch_pc;
      end else begin
        redir_valid_r <= 1'b0;
      end
      if (i_need_pick) begin
        step_done_r <= 1'b0;
      end else if (i_id_advance) begin
        step_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_en) begin
      id_ctx_r         <= run_ctx_r;
      id_pc_r          <= fetch_pc;
      id_fetch_fault_r <= fetch_pc[XLEN-1:14] != '0;
      id_bp_r          <= bp_fetch;
      for (int l = 0; l < NUM_LOOP; l++) begin
        id_at_end_r[l] <= fetch_pc == i_loop_end[run_ctx_r][l];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_fetch_en      = fetch_en;
  assign o_fetch_word    = fetch_pc[13:2];
  assign o_run_valid     = run_valid_r;
  assign o_run_ctx       = run_ctx_r;
  assign o_id_valid      = id_valid_r;
  assign o_id_ctx        = id_ctx_r;
  assign o_id_pc         = id_pc_r;
  assign o_id_insn       = id_compressed ? {16'h0, id_raw[15:0]} : id_raw;
  assign o_id_dec        = id_dec;
  assign o_id_compressed = id_compressed;
  assign o_id_fault      = id_fault;
  assign o_id_take1      = id_take1;
  assign o_id_take0      = id_take0;
  assign o_id_next_pc    = id_next_pc;
  assign o_id_halt_req   = id_halt_req;
  assign o_id_is_yield   = id_is_yield;
  assign o_id_stall      = id_stall;
  assign o_id_late_risk  = id_late_risk;
  assign o_bp_match      = bp_match;

  // The stage records are passed whole, and only some fields are needed here
  logic unused_stage_fields;

  assign unused_stage_fields = ^{i_ex, i_mem, i_wb};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_redirect_empty_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) redir_valid_r |-> !id_valid_r);

endmodule
