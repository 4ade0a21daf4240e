// =============================================================================
// ak_ctl_decode.sv : RV32IMC, Zicsr and custom instruction decoder
// =============================================================================

module ak_ctl_decode
  import ak_pkg::*;
  import ak_ctl_pkg::*;
#(
    parameter logic [NUM_UNIT-1:0] UNITS_BUILT = 6'b000001
) (
    input  logic [31:0] i_insn,
    output dec_t        o_dec,
    output logic        o_compressed
);

  // ===========================================================================
  // Compressed expansion
  // ===========================================================================

  logic [31:0] expanded;
  logic        rvc_illegal;
  logic [31:0] insn;

  ak_ctl_rvc u_rvc (
      .i_insn   (i_insn[15:0]),
      .o_insn   (expanded),
      .o_illegal(rvc_illegal)
  );

  assign o_compressed = (i_insn[1:0] != 2'b11);
  assign insn         = o_compressed ? expanded : i_insn;

  // ===========================================================================
  // Fields and immediates
  // ===========================================================================

  logic [ 6:0] opcode;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign funct7 = insn[31:25];
  assign imm_i  = {{20{insn[31]}}, insn[31:20]};
  assign imm_s  = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_b  = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  assign imm_u  = {insn[31:12], 12'h0};
  assign imm_j  = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};

  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_OPIMM = 7'b0010011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_FENCE = 7'b0001111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic csr_known;
  logic csr_write;
  logic [7:0] units_built_ext;

  assign units_built_ext = 8'(UNITS_BUILT);

  always_comb begin
    case (insn[31:20])
      CSR_CYCLE, CSR_TIME, CSR_INSTRET, CSR_CYCLEH, CSR_TIMEH, CSR_INSTRETH,
      CSR_MHARTID, CSR_GROUP, CSR_EPOCH:
      csr_known = 1'b1;
      default: csr_known = 1'b0;
    endcase

    // Set and clear with x0 or a zero immediate only read
    csr_write = (funct3[1:0] == 2'b01) || (insn[19:15] != 5'd0);
  end

  always_comb begin
    o_dec        = '0;
    o_dec.kind   = K_ILLEGAL;
    o_dec.alu_op = ALU_ADD;
    o_dec.src_a  = SRC_A_REG;
    o_dec.rs1    = insn[19:15];
    o_dec.rs2    = insn[24:20];
    o_dec.rd     = insn[11:7];
    o_dec.funct3 = funct3;
    o_dec.funct7 = funct7;
    o_dec.csr    = insn[31:20];
    o_dec.imm    = imm_i;

    case (opcode)
      OPC_LUI: begin
        o_dec.kind      = K_ALU;
        o_dec.alu_op    = ALU_B;
        o_dec.src_b_imm = 1'b1;
        o_dec.imm       = imm_u;
        o_dec.rd_we     = 1'b1;
      end

      OPC_AUIPC: begin
        o_dec.kind      = K_ALU;
        o_dec.src_a     = SRC_A_PC;
        o_dec.src_b_imm = 1'b1;
        o_dec.imm       = imm_u;
        o_dec.rd_we     = 1'b1;
      end

      OPC_JAL: begin
        o_dec.kind  = K_JAL;
        o_dec.imm   = imm_j;
        o_dec.rd_we = 1'b1;
      end

      OPC_JALR: begin
        if (funct3 == 3'b000) begin
          o_dec.kind    = K_JALR;
          o_dec.use_rs1 = 1'b1;
          o_dec.rd_we   = 1'b1;
        end
      end

      OPC_BRANCH: begin
        if (funct3[2:1] != 2'b01) begin
          o_dec.kind    = K_BRANCH;
          o_dec.imm     = imm_b;
          o_dec.use_rs1 = 1'b1;
          o_dec.use_rs2 = 1'b1;
        end
      end

      OPC_LOAD: begin
        if (funct3 inside {3'b000, 3'b001, 3'b010, 3'b100, 3'b101}) begin
          o_dec.kind    = K_LOAD;
          o_dec.use_rs1 = 1'b1;
          o_dec.rd_we   = 1'b1;
        end
      end

      OPC_STORE: begin
        if (funct3 inside {3'b000, 3'b001, 3'b010}) begin
          o_dec.kind    = K_STORE;
          o_dec.imm     = imm_s;
          o_dec.use_rs1 = 1'b1;
          o_dec.use_rs2 = 1'b1;
        end
      end

      OPC_OPIMM: begin
        o_dec.use_rs1   = 1'b1;
        o_dec.src_b_imm = 1'b1;
        o_dec.rd_we     = 1'b1;
        o_dec.kind      = K_ALU;
        case (funct3)
          3'b000: o_dec.alu_op = ALU_ADD;
          3'b010: o_dec.alu_op = ALU_SLT;
          3'b011: o_dec.alu_op = ALU_SLTU;
          3'b100: o_dec.alu_op = ALU_XOR;
          3'b110: o_dec.alu_op = ALU_OR;
          3'b111: o_dec.alu_op = ALU_AND;
          3'b001: begin
            o_dec.alu_op = ALU_SLL;
            if (funct7 != 7'b0000000) o_dec.kind = K_ILLEGAL;
          end
          default: begin
            o_dec.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            if (funct7 != 7'b0000000 && funct7 != 7'b0100000) o_dec.kind = K_ILLEGAL;
          end
        endcase
      end

      OPC_OP: begin
        o_dec.use_rs1 = 1'b1;
        o_dec.use_rs2 = 1'b1;
        o_dec.rd_we   = 1'b1;
        if (funct7 == 7'b0000001) begin
          o_dec.kind = funct3[2] ? K_DIV : K_MUL;
        end else if (funct7 == 7'b0000000 || (funct7 == 7'b0100000 &&
                                              (funct3 == 3'b000 || funct3 == 3'b101))) begin
          o_dec.kind = K_ALU;
          case (funct3)
            3'b000:  o_dec.alu_op = funct7[5] ? ALU_SUB : ALU_ADD;
            3'b001:  o_dec.alu_op = ALU_SLL;
            3'b010:  o_dec.alu_op = ALU_SLT;
            3'b011:  o_dec.alu_op = ALU_SLTU;
            3'b100:  o_dec.alu_op = ALU_XOR;
            3'b101:  o_dec.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            3'b110:  o_dec.alu_op = ALU_OR;
            default: o_dec.alu_op = ALU_AND;
          endcase
        end else begin
          o_dec.use_rs1 = 1'b0;
          o_dec.use_rs2 = 1'b0;
          o_dec.rd_we   = 1'b0;
        end
      end

      OPC_FENCE: begin
        if (funct3 == 3'b000 || funct3 == 3'b001) o_dec.kind = K_NOP;
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          if (insn == 32'h0010_0073) o_dec.kind = K_EBREAK;
        end else if (funct3 != 3'b100 && csr_known && !csr_write) begin
          o_dec.kind  = K_CSR;
          o_dec.rd_we = 1'b1;
        end
      end

      OPC_TASK: begin
        o_dec.use_rs1 = 1'b1;
        case (funct3)
          F3_TASK: begin
            case (funct7)
              F7_YIELD: begin
                o_dec.kind    = K_YIELD;
                o_dec.use_rs1 = 1'b0;
              end
              F7_WAIT: begin
                o_dec.kind  = K_WAIT;
                o_dec.rd_we = 1'b1;
              end
              F7_VWAIT: o_dec.kind = K_VWAIT;
              F7_POST:  o_dec.kind = K_POST;
              F7_DONE: begin
                o_dec.kind    = K_DONE;
                o_dec.use_rs1 = 1'b0;
              end
              F7_REARM: o_dec.kind = K_REARM;
              F7_ABORT: o_dec.kind = K_ABORT;
              default:  o_dec.use_rs1 = 1'b0;
            endcase
          end
          F3_BANK: begin
            if (funct7 <= 7'd2) begin
              o_dec.kind    = K_OWN;
              o_dec.use_rs2 = (funct7 == 7'd1);
            end
          end
          F3_RESULT: begin
            o_dec.use_rs1 = 1'b0;
            if (funct7[6:5] == 2'b00 && funct7[3:2] != 2'b11) begin
              o_dec.kind  = K_VRES;
              o_dec.rd_we = 1'b1;
            end
          end
          default: o_dec.use_rs1 = 1'b0;
        endcase
      end

      OPC_DESC: begin
        if (funct7[6:2] == 5'd0 && funct3 == F3_SETDESC) begin
          o_dec.kind    = K_SETDESC;
          o_dec.use_rs1 = 1'b1;
          o_dec.use_rs2 = 1'b1;
        end else if (funct7[6:2] == 5'd0 && funct3 == F3_SETPARAM) begin
          o_dec.kind    = K_SETPARAM;
          o_dec.use_rs1 = 1'b1;
        end
      end

      OPC_LOOP: begin
        if (funct3[2:1] == 2'b00) begin
          o_dec.kind    = K_LOOP;
          o_dec.use_rs1 = 1'b1;
        end
      end

      OPC_ISSUE: begin
        if (units_built_ext[funct3] && insn[11:9] == 3'd0 && !insn[19] && insn[24:20] == 5'd0) begin
          o_dec.kind = K_ISSUE;
        end
        // A descriptor slot for which the unit has no port
        if ((insn[18:15] & ~unit_slots(unit_e'(funct3))) != '0) o_dec.kind = K_ILLEGAL;
      end

      default: ;
    endcase

    if (o_dec.kind == K_ILLEGAL || (o_compressed && rvc_illegal) ||
        (!o_compressed && i_insn[4:2] == 3'b111)) begin
      o_dec.kind    = K_ILLEGAL;
      o_dec.use_rs1 = 1'b0;
      o_dec.use_rs2 = 1'b0;
      o_dec.rd_we   = 1'b0;
    end

    if (o_dec.rd == 5'd0) o_dec.rd_we = 1'b0;
  end

endmodule
