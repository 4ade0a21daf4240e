// =============================================================================
// ak_ctl_stages.sv : EX, MEM and WB registers, retire trace
// =============================================================================

module ak_ctl_stages
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stall and squash
    input logic               i_front_hold,
    input logic [NUM_CTX-1:0] i_gone,
    input logic [NUM_CTX-1:0] i_restart,

    // Divide result
    input logic             i_div_take,
    input logic [CTX_W-1:0] i_div_ctx,
    input logic [ XLEN-1:0] i_div_pc,
    input logic [ XLEN-1:0] i_div_insn,
    input logic [ XLEN-1:0] i_div_result,
    input logic [      4:0] i_div_rd,

    // Instruction in ID
    input logic             i_id_advance,
    input logic [CTX_W-1:0] i_id_ctx,
    input logic [ XLEN-1:0] i_id_pc,
    input logic [ XLEN-1:0] i_id_insn,
    input logic             i_id_compressed,
    input logic             i_id_fault,
    input dec_t             i_id_dec,
    input logic [ XLEN-1:0] i_id_rs1_val,
    input logic [ XLEN-1:0] i_id_rs2_val,
    input logic             i_id_fast,
    input logic             i_id_take1,
    input logic             i_id_take0,

    // EX results
    input logic                               i_ex_complete,
    input logic    [    XLEN-1:0]             i_ex_rs1,
    input logic    [    XLEN-1:0]             i_ex_rs2,
    input logic    [    XLEN-1:0]             i_ex_result,
    input logic    [  ADDR_W-1:0]             i_ex_addr,
    input logic    [         3:0]             i_ex_strobe,
    input logic    [    XLEN-1:0]             i_ex_store_data,
    input logic                               i_ex_is_mem,
    input region_e                            i_ex_region,
    input logic    [         3:0][      33:0] i_mul_partial,
    input logic    [NUM_DESC-1:0][BANK_W-1:0] i_ex_banks,
    input logic    [NUM_DESC-1:0]             i_ex_bank_valid,
    input logic    [  BANK_W-1:0]             i_own_bank,

    // MEM results
    input  logic                               i_mem_advance,
    input  logic                               i_mem_evt,
    input  logic                               i_mem_dead,
    input  logic    [   XLEN-1:0]              i_mem_value,
    input  logic    [   XLEN-1:0]              i_mem_strobe_mask,
    // Kill acknowledge and retire trace
    input  kill_t                              i_kill,
    input  logic    [NUM_CTX-1:0][GROUP_W-1:0] i_group,
    output logic                               o_kill_ack,
    output retire_t                            o_retire,

    // Stage registers
    output ex_t  o_ex,
    output mem_t o_mem,
    output wb_t  o_wb
);

  ex_t           ex_r;
  mem_t          mem_r;
  wb_t           wb_r;
  retire_t       retire_r;
  ex_t           ex_nxt;
  mem_t          mem_nxt;
  wb_t           wb_nxt;

  // The multiplier gets its own copies of the operands with their sign bits,
  // so that the partial products start from lightly loaded registers
  logic    [1:0] mul_sign;

  assign mul_sign[0] = i_id_dec.funct3[1:0] != 2'b11 && i_id_rs1_val[XLEN-1];
  assign mul_sign[1] = !i_id_dec.funct3[1] && i_id_rs2_val[XLEN-1];

  always_comb begin
    ex_nxt = ex_r;
    if (!i_front_hold) ex_nxt.valid = 1'b0;

    // A held instruction keeps its forwarded operands, because the producer
    // may retire while it waits.
    if (!ex_r.pseudo) begin
      ex_nxt.rs1_val = i_ex_rs1;
      ex_nxt.rs2_val = i_ex_rs2;
    end
    if (ex_r.valid && i_gone[ex_r.ctx]) ex_nxt.valid = 1'b0;
    if (i_mem_evt && ex_r.ctx == mem_r.ctx && !ex_r.pseudo) ex_nxt.valid = 1'b0;

    if (i_div_take) begin
      ex_nxt           = '0;
      ex_nxt.valid     = 1'b1;
      ex_nxt.pseudo    = 1'b1;
      ex_nxt.ctx       = i_div_ctx;
      ex_nxt.pc        = i_div_pc;
      ex_nxt.insn      = i_div_insn;
      ex_nxt.rs1_val   = i_div_result;
      ex_nxt.dec.kind  = K_ALU;
      ex_nxt.dec.rd    = i_div_rd;
      ex_nxt.dec.rd_we = i_div_rd != 5'd0;
    end else if (i_id_advance) begin
      ex_nxt.valid       = 1'b1;
      ex_nxt.pseudo      = 1'b0;
      ex_nxt.ctx         = i_id_ctx;
      ex_nxt.pc          = i_id_pc;
      ex_nxt.insn        = i_id_insn;
      ex_nxt.compressed  = i_id_compressed;
      ex_nxt.fetch_fault = i_id_fault;
      ex_nxt.dec         = i_id_dec;
      ex_nxt.rs1_val     = i_id_rs1_val;
      ex_nxt.rs2_val     = i_id_rs2_val;
      ex_nxt.fast        = i_id_fast;
      ex_nxt.loop_dec    = i_id_take1 || i_id_take0;
      ex_nxt.loop_level  = i_id_take1;
      ex_nxt.mul_op[0]   = {mul_sign[0], i_id_rs1_val};
      ex_nxt.mul_op[1]   = {mul_sign[1], i_id_rs2_val};
    end
  end

  always_comb begin
    mem_nxt = mem_r;
    if (i_mem_advance || (mem_r.valid && i_mem_evt)) mem_nxt.valid = 1'b0;

    if (i_ex_complete && !(ex_r.dec.kind == K_DIV && !ex_r.pseudo)) begin
      mem_nxt.valid = 1'b1;
      mem_nxt.ctx = ex_r.ctx;
      mem_nxt.pc = ex_r.pc;
      mem_nxt.insn = ex_r.insn;
      mem_nxt.rd_we = ex_r.dec.rd_we;
      mem_nxt.rd = ex_r.dec.rd;
      mem_nxt.result = i_ex_result;
      mem_nxt.funct3 = ex_r.dec.funct3;
      mem_nxt.addr = i_ex_addr;
      mem_nxt.write = ex_r.dec.kind == K_STORE;
      mem_nxt.strobe = ex_r.dec.kind == K_STORE ? i_ex_strobe : 4'h0;
      mem_nxt.wdata = i_ex_store_data;
      mem_nxt.bus_reg = i_ex_region == RG_REG;
      mem_nxt.partial = i_mul_partial;
      mem_nxt.loop_dec = ex_r.loop_dec;
      mem_nxt.loop_level = ex_r.loop_level;
      mem_nxt.is_issue = ex_r.dec.kind == K_ISSUE;
      mem_nxt.unit = ex_r.dec.funct3;
      mem_nxt.bank_valid = ex_r.dec.kind == K_ISSUE ? i_ex_bank_valid :
                           ex_r.dec.kind == K_OWN ? 4'b0001 : 4'b0000;
      mem_nxt.banks = ex_r.dec.kind == K_ISSUE ? i_ex_banks : {NUM_DESC{i_own_bank}};

      if (ex_r.pseudo) begin
        mem_nxt.kind = M_ALU;
      end else if (ex_r.dec.kind == K_MUL) begin
        mem_nxt.kind = M_MUL;
      end else if (i_ex_is_mem && i_ex_region != RG_DTCM) begin
        mem_nxt.kind = M_BUS;
      end else if (ex_r.dec.kind == K_LOAD) begin
        mem_nxt.kind = M_LOAD;
      end else if (ex_r.dec.kind == K_STORE) begin
        mem_nxt.kind = (ex_r.dec.funct3[1:0] == 2'b10) ? M_STORE : M_RMW;
      end else begin
        mem_nxt.kind = M_ALU;
      end
    end
  end

  always_comb begin
    wb_nxt        = wb_r;
    wb_nxt.valid  = i_mem_advance && !(mem_r.kind == M_BUS && i_mem_dead) && !i_restart[mem_r.ctx];
    wb_nxt.ctx    = mem_r.ctx;
    wb_nxt.pc     = mem_r.pc;
    wb_nxt.insn   = mem_r.insn;
    wb_nxt.rd_we  = mem_r.rd_we;
    wb_nxt.rd     = mem_r.rd;
    wb_nxt.value  = i_mem_value;
    wb_nxt.mem_we = mem_r.write;
    wb_nxt.addr   = mem_r.addr;
    wb_nxt.strobe = mem_r.strobe;
    wb_nxt.wdata  = mem_r.wdata & i_mem_strobe_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_r.valid  <= 1'b0;
      mem_r.valid <= 1'b0;
      wb_r.valid  <= 1'b0;
    end else begin
      ex_r  <= ex_nxt;
      mem_r <= mem_nxt;
      wb_r  <= wb_nxt;
    end
  end

  // ===========================================================================
  // Kill acknowledge
  // ===========================================================================

  // A bank or register access that was accepted before the kill retires
  // after it, so the restart waits until MEM holds no access of the groups
  logic kill_ack_r;
  logic mem_killed;

  assign mem_killed = mem_r.valid && mem_r.kind == M_BUS && i_kill.groups[i_group[mem_r.ctx]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) kill_ack_r <= 1'b0;
    else kill_ack_r <= i_kill.valid && !mem_killed;
  end

  assign o_kill_ack = kill_ack_r && i_kill.valid;

  // ===========================================================================
  // Retire trace
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r <= '0;
    end else begin
      retire_r.valid      <= wb_r.valid;
      retire_r.ctx        <= wb_r.ctx;
      retire_r.pc         <= wb_r.pc;
      retire_r.insn       <= wb_r.insn;
      retire_r.rd_we      <= wb_r.rd_we;
      retire_r.rd         <= wb_r.rd;
      retire_r.rd_value   <= wb_r.value;
      retire_r.mem_we     <= wb_r.mem_we;
      retire_r.mem_addr   <= wb_r.addr;
      retire_r.mem_strobe <= wb_r.strobe;
      retire_r.mem_wdata  <= wb_r.wdata;
    end
  end

  assign o_retire = retire_r;

  assign o_ex     = ex_r;
  assign o_mem    = mem_r;
  assign o_wb     = wb_r;

endmodule
