// =============================================================================
// ak_ctl_rvc.sv : RVC to RV32I instruction expansion
// =============================================================================

module ak_ctl_rvc (
    input  logic [15:0] i_insn,
    output logic [31:0] o_insn,
    output logic        o_illegal
);

  // ===========================================================================
  // Encoders
  // ===========================================================================

  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rd, logic [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], 7'b0100011};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rd, logic [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  localparam logic [6:0] OPC_OPIMM = 7'b0010011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LOADI = 7'b0000011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // ===========================================================================
  // Fields
  // ===========================================================================

  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs2_short;
  logic [11:0] imm6;
  logic [11:0] addi4spn_imm;
  logic [11:0] lw_imm;
  logic [11:0] lwsp_imm;
  logic [11:0] swsp_imm;
  logic [11:0] addi16sp_imm;
  logic [20:1] j_imm;
  logic [12:1] b_imm;

  assign rd_full = i_insn[11:7];
  assign rs2_full = i_insn[6:2];
  assign rd_short = {2'b01, i_insn[9:7]};
  assign rs2_short = {2'b01, i_insn[4:2]};
  assign imm6 = {{7{i_insn[12]}}, i_insn[6:2]};
  assign addi4spn_imm = {2'b00, i_insn[10:7], i_insn[12:11], i_insn[5], i_insn[6], 2'b00};
  assign lw_imm = {5'b0, i_insn[5], i_insn[12:10], i_insn[6], 2'b00};
  assign lwsp_imm = {4'b0, i_insn[3:2], i_insn[12], i_insn[6:4], 2'b00};
  assign swsp_imm = {4'b0, i_insn[8:7], i_insn[12:9], 2'b00};
  assign addi16sp_imm = {{3{i_insn[12]}}, i_insn[4:3], i_insn[5], i_insn[2], i_insn[6], 4'b0};
  assign j_imm = {
    {10{i_insn[12]}},
    i_insn[8],
    i_insn[10:9],
    i_insn[6],
    i_insn[7],
    i_insn[2],
    i_insn[11],
    i_insn[5:3]
  };
  assign b_imm = {{5{i_insn[12]}}, i_insn[6:5], i_insn[2], i_insn[11:10], i_insn[4:3]};

  // ===========================================================================
  // Expansion
  // ===========================================================================

  always_comb begin
    o_insn    = 32'h0;
    o_illegal = 1'b0;

    case ({
      i_insn[1:0], i_insn[15:13]
    })
      // Quadrant 0
      5'b00_000: begin
        o_insn    = enc_i(addi4spn_imm, 5'd2, 3'b000, rs2_short, OPC_OPIMM);
        o_illegal = (i_insn[12:5] == 8'h0);
      end
      5'b00_010: o_insn = enc_i(lw_imm, rd_short, 3'b010, rs2_short, OPC_LOADI);
      5'b00_110: o_insn = enc_s(lw_imm, rs2_short, rd_short, 3'b010);

      // Quadrant 1
      5'b01_000: o_insn = enc_i(imm6, rd_full, 3'b000, rd_full, OPC_OPIMM);
      5'b01_001: o_insn = enc_j(j_imm[20:1], 5'd1);
      5'b01_010: o_insn = enc_i(imm6, 5'd0, 3'b000, rd_full, OPC_OPIMM);
      5'b01_011: begin
        if (rd_full == 5'd2) begin
          o_insn    = enc_i(addi16sp_imm, 5'd2, 3'b000, 5'd2, OPC_OPIMM);
          o_illegal = (addi16sp_imm == 12'h0);
        end else begin
          o_insn    = {{15{i_insn[12]}}, i_insn[6:2], rd_full, OPC_LUI};
          o_illegal = ({i_insn[12], i_insn[6:2]} == 6'h0);
        end
      end
      5'b01_100: begin
        case (i_insn[11:10])
          2'b00: begin
            o_insn    = enc_r(7'b0000000, i_insn[6:2], rd_short, 3'b101, rd_short, OPC_OPIMM);
            o_illegal = i_insn[12];
          end
          2'b01: begin
            o_insn    = enc_r(7'b0100000, i_insn[6:2], rd_short, 3'b101, rd_short, OPC_OPIMM);
            o_illegal = i_insn[12];
          end
          2'b10: o_insn = enc_i(imm6, rd_short, 3'b111, rd_short, OPC_OPIMM);
          default: begin
            o_illegal = i_insn[12];
            case (i_insn[6:5])
              2'b00:   o_insn = enc_r(7'b0100000, rs2_short, rd_short, 3'b000, rd_short, OPC_OP);
              2'b01:   o_insn = enc_r(7'b0000000, rs2_short, rd_short, 3'b100, rd_short, OPC_OP);
              2'b10:   o_insn = enc_r(7'b0000000, rs2_short, rd_short, 3'b110, rd_short, OPC_OP);
              default: o_insn = enc_r(7'b0000000, rs2_short, rd_short, 3'b111, rd_short, OPC_OP);
            endcase
          end
        endcase
      end
      5'b01_101: o_insn = enc_j(j_imm[20:1], 5'd0);
      5'b01_110: o_insn = enc_b(b_imm[12:1], 5'd0, rd_short, 3'b000);
      5'b01_111: o_insn = enc_b(b_imm[12:1], 5'd0, rd_short, 3'b001);

      // Quadrant 2
      5'b10_000: begin
        o_insn    = enc_r(7'b0000000, i_insn[6:2], rd_full, 3'b001, rd_full, OPC_OPIMM);
        o_illegal = i_insn[12];
      end
      5'b10_010: begin
        o_insn    = enc_i(lwsp_imm, 5'd2, 3'b010, rd_full, OPC_LOADI);
        o_illegal = (rd_full == 5'd0);
      end
      5'b10_100: begin
        if (!i_insn[12]) begin
          if (rs2_full == 5'd0) begin
            o_insn    = enc_i(12'h0, rd_full, 3'b000, 5'd0, OPC_JALR);
            o_illegal = (rd_full == 5'd0);
          end else begin
            o_insn = enc_r(7'b0000000, rs2_full, 5'd0, 3'b000, rd_full, OPC_OP);
          end
        end else begin
          if (rs2_full == 5'd0 && rd_full == 5'd0) begin
            o_insn = enc_i(12'h1, 5'd0, 3'b000, 5'd0, OPC_SYSTEM);
          end else if (rs2_full == 5'd0) begin
            o_insn = enc_i(12'h0, rd_full, 3'b000, 5'd1, OPC_JALR);
          end else begin
            o_insn = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP);
          end
        end
      end
      5'b10_110: o_insn = enc_s(swsp_imm, rs2_full, 5'd2, 3'b010);

      default: o_illegal = 1'b1;
    endcase
  end

endmodule
