// =============================================================================
// ak_ctl_div.sv : iterative radix-2 divider with context tag
// =============================================================================

module ak_ctl_div
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Start, only while idle
    input logic                i_start,
    input div_op_e             i_op,
    input logic    [ XLEN-1:0] i_dividend,
    input logic    [ XLEN-1:0] i_divisor,
    input logic    [CTX_W-1:0] i_ctx,
    input logic    [      4:0] i_rd,
    input logic    [ XLEN-1:0] i_pc,
    input logic    [ XLEN-1:0] i_insn,

    // Divide in EX, started or not, for the reservation
    input  logic i_request,
    output logic o_blocked,

    // Drop the operation of a parked or restarted context
    input logic [NUM_CTX-1:0] i_cancel,

    // Status and result
    output logic             o_busy,
    output logic             o_done,
    output logic [CTX_W-1:0] o_ctx,
    output logic [      4:0] o_rd,
    output logic [ XLEN-1:0] o_pc,
    output logic [ XLEN-1:0] o_insn,
    output logic [ XLEN-1:0] o_result,
    input  logic             i_take
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_RUN  = 2'd1,
    ST_FIX  = 2'd2,
    ST_DONE = 2'd3
  } state_e;

  state_e             state_r;
  logic   [      5:0] count_r;
  logic   [ XLEN-1:0] quotient_r;
  logic   [ XLEN-1:0] remainder_r;
  logic   [ XLEN-1:0] divisor_r;
  logic               negate_q_r;
  logic               negate_r_r;
  logic               want_rem_r;
  logic               by_zero_r;
  logic   [ XLEN-1:0] dividend_r;
  logic   [ XLEN-1:0] result_r;
  logic   [CTX_W-1:0] ctx_r;
  logic   [      4:0] rd_r;
  logic   [ XLEN-1:0] pc_r;
  logic   [ XLEN-1:0] insn_r;

  logic               is_signed;
  logic               a_neg;
  logic               b_neg;
  logic   [   XLEN:0] trial;
  logic   [   XLEN:0] shifted;

  assign is_signed = (i_op == DIV_S) || (i_op == REM_S);
  assign a_neg     = is_signed && i_dividend[XLEN-1];
  assign b_neg     = is_signed && i_divisor[XLEN-1];

  // One restoring step per cycle
  assign shifted   = {remainder_r[XLEN-1:0], quotient_r[XLEN-1]};
  assign trial     = shifted - {1'b0, divisor_r};

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      count_r <= '0;
    end else if (state_r != ST_IDLE && i_cancel[ctx_r]) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:
        if (i_start) begin
          state_r <= ST_RUN;
          count_r <= 6'd32;
        end
        ST_RUN: begin
          count_r <= count_r - 6'd1;
          if (count_r == 6'd1) state_r <= ST_FIX;
        end
        ST_FIX:  state_r <= ST_DONE;
        default: if (i_take) state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_IDLE:
      if (i_start) begin
        quotient_r  <= a_neg ? (~i_dividend + 1'b1) : i_dividend;
        divisor_r   <= b_neg ? (~i_divisor + 1'b1) : i_divisor;
        remainder_r <= '0;
        negate_q_r  <= a_neg ^ b_neg;
        negate_r_r  <= a_neg;
        want_rem_r  <= (i_op == REM_S) || (i_op == REM_U);
        by_zero_r   <= (i_divisor == '0);
        dividend_r  <= i_dividend;
        ctx_r       <= i_ctx;
        rd_r        <= i_rd;
        pc_r        <= i_pc;
        insn_r      <= i_insn;
      end
      ST_RUN: begin
        if (!trial[XLEN]) begin
          remainder_r <= trial[XLEN-1:0];
          quotient_r  <= {quotient_r[XLEN-2:0], 1'b1};
        end else begin
          remainder_r <= shifted[XLEN-1:0];
          quotient_r  <= {quotient_r[XLEN-2:0], 1'b0};
        end
      end
      ST_FIX: begin
        if (want_rem_r) begin
          result_r <= by_zero_r ? dividend_r : negate_r_r ? (~remainder_r + 1'b1) : remainder_r;
        end else begin
          result_r <= by_zero_r ? '1 : negate_q_r ? (~quotient_r + 1'b1) : quotient_r;
        end
      end
      default: ;
    endcase
  end

  assign o_busy   = (state_r != ST_IDLE);
  assign o_done   = (state_r == ST_DONE);
  assign o_ctx    = ctx_r;
  assign o_rd     = rd_r;
  assign o_pc     = pc_r;
  assign o_insn   = insn_r;
  assign o_result = result_r;

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // A context whose divide found the divider busy reserves it, and divides of
  // other contexts retry until it has started. Without this a context that
  // divides at every turn could keep another one out for ever. The
  // reservation lapses after RESERVE_CYCLES in case its owner stays away.
  localparam int unsigned RESERVE_CYCLES = 64;

  logic             reserve_r;
  logic [CTX_W-1:0] reserve_ctx_r;
  logic [      6:0] reserve_age_r;
  logic             refused;

  assign o_blocked = o_busy || (reserve_r && reserve_ctx_r != i_ctx);
  assign refused   = i_request && o_busy && o_ctx != i_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_r     <= 1'b0;
      reserve_ctx_r <= '0;
      reserve_age_r <= '0;
    end else if (reserve_r) begin
      reserve_age_r <= reserve_age_r + 7'd1;
      if ((i_start && i_ctx == reserve_ctx_r) || i_cancel[reserve_ctx_r] ||
          reserve_age_r == 7'(RESERVE_CYCLES - 1)) begin
        reserve_r <= 1'b0;
      end
    end else if (refused) begin
      reserve_r     <= 1'b1;
      reserve_ctx_r <= i_ctx;
      reserve_age_r <= '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_take_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> state_r == ST_DONE);

endmodule
