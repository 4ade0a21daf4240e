// =============================================================================
// ak_sched_timer.sv : four programmable event timers
// =============================================================================

module ak_sched_timer
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_acc_t i_reg,
    output reg_ans_t o_reg,

    // Expiry pulses, posted to the timer's group
    output logic [NUM_TIMER-1:0]              o_fire,
    output logic [NUM_TIMER-1:0][GROUP_W-1:0] o_group
);

  logic [NUM_TIMER-1:0]              enable_r;
  logic [NUM_TIMER-1:0]              periodic_r;
  logic [NUM_TIMER-1:0][GROUP_W-1:0] group_r;
  logic [NUM_TIMER-1:0][   XLEN-1:0] period_r;
  logic [NUM_TIMER-1:0][   XLEN-1:0] count_r;
  logic [NUM_TIMER-1:0]              fire_r;

  logic                              reg_hit;
  logic [          1:0]              reg_timer;
  logic [          3:0]              reg_off;
  logic                              wr_ctrl;
  logic                              wr_period;

  assign reg_hit   = i_reg.valid && (i_reg.addr[11:8] == 4'h8) && (i_reg.addr[7:6] == 2'b00);
  assign reg_timer = i_reg.addr[5:4];
  assign reg_off   = i_reg.addr[3:0];
  assign wr_ctrl   = reg_hit && i_reg.write && (reg_off == TMR_CTRL);
  assign wr_period = reg_hit && i_reg.write && (reg_off == TMR_PERIOD);

  // ===========================================================================
  // Count down
  // ===========================================================================

  // The count is loaded with PERIOD - 1, so an expiry comes PERIOD cycles
  // after the enabling write and every PERIOD cycles after that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r   <= '0;
      periodic_r <= '0;
      group_r    <= '0;
      period_r   <= '0;
      count_r    <= '0;
      fire_r     <= '0;
    end else begin
      for (int k = 0; k < NUM_TIMER; k++) begin
        fire_r[k] <= 1'b0;
        if (enable_r[k]) begin
          if (count_r[k] == '0) begin
            fire_r[k]  <= 1'b1;
            count_r[k] <= (period_r[k] == '0) ? '0 : period_r[k] - 1'b1;
            if (!periodic_r[k]) enable_r[k] <= 1'b0;
          end else begin
            count_r[k] <= count_r[k] - 1'b1;
          end
        end
      end

      if (wr_period) period_r[reg_timer] <= i_reg.wdata;
      if (wr_ctrl) begin
        enable_r[reg_timer]   <= i_reg.wdata[0];
        periodic_r[reg_timer] <= i_reg.wdata[1];
        group_r[reg_timer]    <= i_reg.wdata[12:8];
        count_r[reg_timer]    <= (period_r[reg_timer] == '0) ? '0 : period_r[reg_timer] - 1'b1;
      end
    end
  end

  assign o_fire  = fire_r;
  assign o_group = group_r;

  // ===========================================================================
  // Register read
  // ===========================================================================

  always_comb begin
    o_reg.hit   = reg_hit;
    o_reg.err   = 1'b0;
    o_reg.rdata = '0;
    case (reg_off)
      TMR_CTRL:
      o_reg.rdata = {19'd0, group_r[reg_timer], 6'd0, periodic_r[reg_timer], enable_r[reg_timer]};
      TMR_PERIOD: o_reg.rdata = period_r[reg_timer];
      TMR_COUNT: begin
        o_reg.rdata = count_r[reg_timer];
        o_reg.err   = reg_hit && i_reg.write;
      end
      default: o_reg.err = reg_hit;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks that look back need $past(i_rst_n), because $past after a reset of
  // one cycle returns the value from before it
  a_fire_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && |o_fire |-> |$past(
      enable_r
  ));
`endif

endmodule
