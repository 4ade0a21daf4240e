// =============================================================================
// ak_ctl_ex.sv : execute stage arithmetic, checks and results
// =============================================================================

module ak_ctl_ex
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage contents
    input ex_t  i_ex,
    input mem_t i_mem,
    input wb_t  i_wb,

    // Scheduler view and context state
    input logic [NUM_CTX-1:0][NUM_EVENT-1:0]                i_pending,
    input logic [NUM_CTX-1:0][ NUM_UNIT-1:0]                i_busy,
    input logic [NUM_CTX-1:0][  GROUP_W-1:0]                i_group,
    input logic [NUM_CTX-1:0][  EPOCH_W-1:0]                i_epoch,
    input logic [ TIME_W-1:0]                               i_now,
    input logic [NUM_CTX-1:0][         63:0]                i_instret,
    input logic [NUM_CTX-1:0][ NUM_SLOT-1:0][2:0][XLEN-1:0] i_slot,
    input logic                                             i_div_busy,

    // Job and ownership checks
    input logic              i_job_twice,
    input logic [BANK_W-1:0] i_job_twice_bank,
    input logic              i_job_owner_bad,
    input logic [BANK_W-1:0] i_job_owner_bank,
    input logic              i_job_busy,
    input logic              i_own_bad,
    input logic              i_own_busy,
    input logic [BANK_W-1:0] i_own_bank,

    // Operands and addresses
    output logic    [  XLEN-1:0] o_rs1,
    output logic    [  XLEN-1:0] o_rs2,
    output logic    [  XLEN-1:0] o_link,
    output logic    [ADDR_W-1:0] o_addr,
    output logic    [  XLEN-1:0] o_target,
    output logic                 o_taken,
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
    output logic                         o_vwait_leave,
    output logic                         o_abort_own,
    output logic         [NUM_EVENT-1:0] o_pending,

    // Results
    output logic [XLEN-1:0]       o_result,
    output logic [     3:0][33:0] o_mul_partial
);

  // ===========================================================================
  // Operands
  // ===========================================================================

  // MEM wins over WB because it is younger
  logic [4:0] operand_reg[2];
  logic [XLEN-1:0] operand_stored[2];
  logic [XLEN-1:0] operand[2];

  assign operand_reg[0]    = i_ex.dec.rs1;
  assign operand_reg[1]    = i_ex.dec.rs2;
  assign operand_stored[0] = i_ex.rs1_val;
  assign operand_stored[1] = i_ex.rs2_val;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      operand[k] = operand_stored[k];
      if (i_wb.valid && i_wb.rd_we && i_wb.ctx == i_ex.ctx && i_wb.rd == operand_reg[k]) begin
        operand[k] = i_wb.value;
      end
      if (i_mem.valid && i_mem.rd_we && i_mem.ctx == i_ex.ctx && i_mem.rd == operand_reg[k] &&
          i_mem.kind == M_ALU) begin
        operand[k] = i_mem.result;
      end
      if (operand_reg[k] == 5'd0) operand[k] = '0;
    end
  end

  assign o_rs1 = operand[0];
  assign o_rs2 = operand[1];

  // The multiplier reads its own stage registers alone. ID holds a multiply
  // until its operands no longer need forwarding (ak_ctl_fetch).
  logic [XLEN:0] mul_operand[2];

  assign mul_operand[0] = i_ex.mul_op[0];
  assign mul_operand[1] = i_ex.mul_op[1];

  logic [XLEN-1:0] addr;

  assign o_addr = addr[ADDR_W-1:0];

  // ===========================================================================
  // ALU, branches, addresses
  // ===========================================================================

  logic [XLEN-1:0] alu_a;
  logic [XLEN-1:0] alu_b;
  logic [XLEN-1:0] alu_out;

  always_comb begin
    case (i_ex.dec.src_a)
      SRC_A_PC:   alu_a = i_ex.pc;
      SRC_A_ZERO: alu_a = '0;
      default:    alu_a = o_rs1;
    endcase
    alu_b = i_ex.dec.src_b_imm ? i_ex.dec.imm : o_rs2;

    case (i_ex.dec.alu_op)
      ALU_SUB:  alu_out = alu_a - alu_b;
      ALU_SLL:  alu_out = alu_a << alu_b[4:0];
      ALU_SLT:  alu_out = {31'b0, $signed(alu_a) < $signed(alu_b)};
      ALU_SLTU: alu_out = {31'b0, alu_a < alu_b};
      ALU_XOR:  alu_out = alu_a ^ alu_b;
      ALU_SRL:  alu_out = alu_a >> alu_b[4:0];
      ALU_SRA:  alu_out = $unsigned($signed(alu_a) >>> alu_b[4:0]);
      ALU_OR:   alu_out = alu_a | alu_b;
      ALU_AND:  alu_out = alu_a & alu_b;
      ALU_B:    alu_out = alu_b;
      default:  alu_out = alu_a + alu_b;
    endcase
  end

  assign o_link = i_ex.pc + (i_ex.compressed ? 32'd2 : 32'd4);
  assign addr   = o_rs1 + i_ex.dec.imm;

  always_comb begin
    case (i_ex.dec.funct3)
      3'b000:  o_taken = (o_rs1 == o_rs2);
      3'b001:  o_taken = (o_rs1 != o_rs2);
      3'b100:  o_taken = ($signed(o_rs1) < $signed(o_rs2));
      3'b101:  o_taken = ($signed(o_rs1) >= $signed(o_rs2));
      3'b110:  o_taken = (o_rs1 < o_rs2);
      default: o_taken = (o_rs1 >= o_rs2);
    endcase

    case (i_ex.dec.kind)
      K_JALR:  o_target = {addr[XLEN-1:1], 1'b0};
      K_LOOP:  o_target = o_link;
      default: o_target = i_ex.pc + i_ex.dec.imm;
    endcase
  end

  // Load and store region
  logic misalign;
  logic access_bad;

  assign o_is_mem = i_ex.dec.kind == K_LOAD || i_ex.dec.kind == K_STORE;

  always_comb begin
    case (i_ex.dec.funct3[1:0])
      2'b00:   misalign = 1'b0;
      2'b01:   misalign = addr[0];
      default: misalign = addr[1:0] != 2'b00;
    endcase

    o_region   = RG_DTCM;
    access_bad = 1'b0;
    if (addr[31:20] != '0) begin
      access_bad = 1'b1;
    end else if (addr[19:13] == 7'b0001_000) begin
      o_region = RG_DTCM;
    end else if (addr[19:12] == 8'h20) begin
      o_region   = RG_REG;
      access_bad = i_ex.dec.funct3[1:0] != 2'b10;
    end else if (addr[19:16] == 4'h8) begin
      o_region   = RG_BANK;
      access_bad = i_ex.dec.funct3[1:0] != 2'b10;
    end else begin
      access_bad = 1'b1;
    end

    case (i_ex.dec.funct3[1:0])
      2'b00: begin
        o_strobe     = 4'b0001 << addr[1:0];
        o_store_data = {4{o_rs2[7:0]}};
      end
      2'b01: begin
        o_strobe     = 4'b0011 << addr[1:0];
        o_store_data = {2{o_rs2[15:0]}};
      end
      default: begin
        o_strobe     = 4'b1111;
        o_store_data = o_rs2;
      end
    endcase
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================

  logic [XLEN-1:0] csr_value;


  assign o_pending = i_pending[i_ex.ctx] & o_rs1[NUM_EVENT-1:0];

  always_comb begin
    o_fault = 1'b1;
    o_cause = FC_NONE;
    o_value = '0;
    if (i_ex.pseudo) begin
      o_fault = 1'b0;
    end else if (i_ex.fetch_fault) begin
      o_cause = FC_ACCESS;
      o_value = i_ex.pc;
    end else if (i_ex.dec.kind == K_ILLEGAL) begin
      o_cause = FC_ILLEGAL;
      o_value = i_ex.insn;
    end else if (i_ex.dec.kind == K_EBREAK) begin
      o_cause = FC_EBREAK;
      o_value = i_ex.pc;
    end else if (o_is_mem && misalign) begin
      o_cause = FC_MISALIGN;
      o_value = addr;
    end else if (o_is_mem && access_bad) begin
      o_cause = FC_ACCESS;
      o_value = addr;
    end else if (i_ex.dec.kind == K_ISSUE && i_job_twice) begin
      o_cause = FC_BANK_TWICE;
      o_value = XLEN'(i_job_twice_bank);
    end else if (i_ex.dec.kind == K_ISSUE && i_job_owner_bad) begin
      o_cause = FC_BANK_OWNER;
      o_value = XLEN'(i_job_owner_bank);
    end else if (i_ex.dec.kind == K_OWN && i_own_bad) begin
      o_cause = FC_BANK_OWNER;
      o_value = XLEN'(i_own_bank);
    end else begin
      o_fault = 1'b0;
    end

    o_retry = !o_fault && !i_ex.pseudo &&
               ((i_ex.dec.kind == K_ISSUE && i_job_busy) ||
                (i_ex.dec.kind == K_OWN && i_own_busy) ||
                (i_ex.dec.kind == K_DIV && i_div_busy));
    o_wait_leave = !i_ex.pseudo && i_ex.dec.kind == K_WAIT && o_pending == '0;
    o_vwait_leave = !i_ex.pseudo && i_ex.dec.kind == K_VWAIT &&
                     (i_busy[i_ex.ctx] & o_rs1[NUM_UNIT-1:0]) != '0;
    o_abort_own   = !i_ex.pseudo && !o_fault && i_ex.dec.kind == K_ABORT &&
                     o_rs1[GROUP_W-1:0] == i_group[i_ex.ctx];
  end


  // CSR read
  always_comb begin
    case (i_ex.dec.csr)
      CSR_CYCLE, CSR_TIME: csr_value = i_now;
      CSR_INSTRET:         csr_value = i_instret[i_ex.ctx][31:0];
      CSR_INSTRETH:        csr_value = i_instret[i_ex.ctx][63:32];
      CSR_MHARTID:         csr_value = XLEN'(i_ex.ctx);
      CSR_GROUP:           csr_value = XLEN'(i_group[i_ex.ctx]);
      CSR_EPOCH:           csr_value = XLEN'(i_epoch[i_ex.ctx]);
      default:             csr_value = '0;
    endcase
  end

  always_comb begin
    case (i_ex.dec.kind)
      K_JAL, K_JALR: o_result = o_link;
      K_CSR:         o_result = csr_value;
      K_WAIT:        o_result = XLEN'(o_pending);
      K_VRES: begin
        case (i_ex.dec.funct7[3:2])
          2'd0:    o_result = i_slot[i_ex.ctx][i_ex.dec.funct7[1:0]][0];
          2'd1:    o_result = i_slot[i_ex.ctx][i_ex.dec.funct7[1:0]][1];
          default: o_result = i_slot[i_ex.ctx][i_ex.dec.funct7[1:0]][2];
        endcase
      end
      default:       o_result = i_ex.pseudo ? i_ex.rs1_val : alu_out;
    endcase
  end

  // Multiply, partial products in EX and their sum in MEM
  logic signed [16:0] mul_a_hi;
  logic signed [16:0] mul_b_hi;
  logic signed [16:0] mul_a_lo;
  logic signed [16:0] mul_b_lo;

  always_comb begin
    mul_a_hi = mul_operand[0][XLEN:16];
    mul_b_hi = mul_operand[1][XLEN:16];
    mul_a_lo = {1'b0, mul_operand[0][15:0]};
    mul_b_lo = {1'b0, mul_operand[1][15:0]};
    o_mul_partial[0] = 34'($signed(mul_a_lo) * $signed(mul_b_lo));
    o_mul_partial[1] = 34'($signed(mul_a_hi) * $signed(mul_b_lo));
    o_mul_partial[2] = 34'($signed(mul_a_lo) * $signed(mul_b_hi));
    o_mul_partial[3] = 34'($signed(mul_a_hi) * $signed(mul_b_hi));
  end


  // The stage records are passed whole, and only some fields are needed here
  logic unused_stage_fields;

  assign unused_stage_fields = ^{i_ex, i_mem, i_wb};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Case equality, because a register that was never written reads as X
  a_mul_operands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ex.valid && !i_ex.pseudo && i_ex.dec.kind == K_MUL |->
      mul_operand[0][XLEN-1:0] === operand[0] && mul_operand[1][XLEN-1:0] === operand[1]);

endmodule
