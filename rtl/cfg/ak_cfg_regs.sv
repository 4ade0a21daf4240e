// =============================================================================
// ak_cfg_regs.sv : global, interrupt and breakpoint registers
// =============================================================================

module ak_cfg_regs
  import ak_pkg::*;
  import ak_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One access per cycle, offset from REG_BASE
    input  logic            i_valid,
    input  logic            i_write,
    input  logic [    11:0] i_addr,
    input  logic [XLEN-1:0] i_wdata,
    output logic            o_err,
    output logic [XLEN-1:0] o_rdata,

    // Status inputs
    input logic [ TIME_W-1:0] i_time,
    input logic [NUM_IRQ-1:0] i_irq_set,
    input logic               i_sched_quiet,
    input logic               i_dma_idle,

    // Controls
    output logic                  o_dma_stop,
    output logic    [NUM_CTX-1:0] o_post_mask,
    output bp_cfg_t               o_bp,
    output logic                  o_irq
);

  logic    [NUM_IRQ-1:0] status_r;
  logic    [NUM_IRQ-1:0] enable_r;
  logic                  dma_stop_r;
  logic    [NUM_CTX-1:0] post_r;
  bp_cfg_t               bp_r;

  logic                  global_hit;
  logic                  bp_hit;
  logic                  dma_hit;
  logic    [        1:0] bp_index;
  logic    [        3:0] bp_off;
  logic                  wr;

  assign global_hit = (i_addr[11:8] == 4'h0);
  assign bp_hit     = (i_addr[11:8] == 4'h3) && (i_addr[7:6] == 2'b00);
  assign dma_hit    = (i_addr[11:8] == 4'hB);
  assign bp_index   = i_addr[5:4];
  assign bp_off     = i_addr[3:0];
  assign wr         = i_valid && i_write;

  // ===========================================================================
  // Writes
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r   <= '0;
      enable_r   <= '0;
      dma_stop_r <= 1'b0;
      post_r     <= '0;
      bp_r       <= '0;
    end else begin
      logic [NUM_IRQ-1:0] w1c;
      logic [NUM_IRQ-1:0] set;
      w1c = (wr && global_hit && i_addr[7:0] == REG_IRQ_STATUS) ? i_wdata[NUM_IRQ-1:0] : '0;
      set = i_irq_set;
      if (wr && global_hit && i_addr[7:0] == REG_IRQ_SET) set |= i_wdata[NUM_IRQ-1:0];
      // a source setting a bit in the cycle it is cleared keeps it set
      status_r <= (status_r & ~w1c) | set;

      if (wr && global_hit && i_addr[7:0] == REG_IRQ_ENABLE) enable_r <= i_wdata[NUM_IRQ-1:0];
      if (wr && global_hit && i_addr[7:0] == REG_CTRL) dma_stop_r <= i_wdata[CTRL_DMA_STOP];
      post_r <= (wr && global_hit && i_addr[7:0] == REG_POST) ? i_wdata[NUM_CTX-1:0] : '0;

      if (wr && bp_hit && bp_off == BP_PC) bp_r.pc[bp_index] <= i_wdata;
      if (wr && bp_hit && bp_off == BP_CTRL) begin
        bp_r.enable[bp_index]    <= i_wdata[0];
        bp_r.ctx_match[bp_index] <= i_wdata[1];
        bp_r.ctx[bp_index]       <= i_wdata[6:4];
      end
    end
  end

  // ===========================================================================
  // Reads and errors
  // ===========================================================================

  always_comb begin
    o_err   = 1'b0;
    o_rdata = '0;
    if (global_hit) begin
      case (i_addr[7:0])
        REG_ID: begin
          o_rdata = CFG_ID;
          o_err   = i_write;
        end
        REG_CTRL:       o_rdata = {31'd0, dma_stop_r};
        REG_STATUS: begin
          o_rdata                    = '0;
          o_rdata[STATUS_IDLE]       = i_sched_quiet && i_dma_idle;
          o_rdata[STATUS_DMA_IDLE]   = i_dma_idle;
          o_rdata[STATUS_SCHED_IDLE] = i_sched_quiet;
          o_err                      = i_write;
        end
        REG_TIME: begin
          o_rdata = i_time;
          o_err   = i_write;
        end
        REG_IRQ_STATUS: o_rdata = {{(XLEN - NUM_IRQ) {1'b0}}, status_r};
        REG_IRQ_ENABLE: o_rdata = {{(XLEN - NUM_IRQ) {1'b0}}, enable_r};
        REG_IRQ_SET:    o_rdata = '0;
        REG_POST:       o_rdata = '0;
        default:        o_err = 1'b1;
      endcase
    end else if (bp_hit) begin
      case (bp_off)
        BP_PC: o_rdata = bp_r.pc[bp_index];
        BP_CTRL:
        o_rdata = {
          25'd0, bp_r.ctx[bp_index], 2'd0, bp_r.ctx_match[bp_index], bp_r.enable[bp_index]
        };
        default: o_err = 1'b1;
      endcase
    end else if (!dma_hit) begin
      o_err = 1'b1;
    end
    if (o_err) o_rdata = '0;
  end

  assign o_dma_stop  = dma_stop_r;
  assign o_post_mask = i_rst_n ? post_r : '0;
  assign o_bp        = bp_r;
  assign o_irq       = i_rst_n && |(status_r & enable_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Both checks sample i_rst_n at their start. disable iff reads the current
  // i_rst_n, which a reset of one cycle driven at the clock edge has already
  // raised at the reset edge, where o_irq is gated but status_r is not yet
  // cleared.
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |-> o_irq == |(status_r & enable_r));
  a_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && |i_irq_set |=> (status_r & $past(
      i_irq_set
  )) == $past(
      i_irq_set
  ));
`endif

endmodule
