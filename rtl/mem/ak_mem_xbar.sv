// =============================================================================
// ak_mem_xbar.sv : stream port to bank crossbar
// =============================================================================

module ak_mem_xbar
  import ak_pkg::*;
  import ak_mem_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stream ports
    input  strm_req_t [NUM_PORT-1:0] i_strm_req,
    output strm_rsp_t [NUM_PORT-1:0] o_strm_rsp,
    input  logic      [  BANK_W-1:0] i_dma_wr_bank,

    // Connection selects
    input logic [   BANKS-1:0]             i_bank_conn,
    input logic [   BANKS-1:0][PORT_W-1:0] i_bank_port,
    input logic [NUM_PORT-1:0]             i_port_conn,
    input logic [NUM_PORT-1:0][BANK_W-1:0] i_port_bank,
    input logic [   BANKS-1:0]             i_restart,

    // Bank side
    output logic  [BANKS-1:0] o_wbeat_valid,
    output beat_t [BANKS-1:0] o_wbeat,
    input  logic  [BANKS-1:0] i_wr_ready,
    input  logic  [BANKS-1:0] i_rd_valid,
    input  beat_t [BANKS-1:0] i_rd_beat,
    output logic  [BANKS-1:0] o_rd_pop,
    input  logic  [BANKS-1:0] i_idle,
    input  logic  [BANKS-1:0] i_fault,
    input  logic  [BANKS-1:0] i_wr_last
);

  // Bank numbers are decoded on the bits that BANKS needs
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic [  NUM_PORT-1:0][BANK_SEL_W-1:0] port_sel;
  logic [BANK_SEL_W-1:0]                 dma_sel;

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) port_sel[p] = i_port_bank[p][BANK_SEL_W-1:0];
  end

  assign dma_sel = i_dma_wr_bank[BANK_SEL_W-1:0];

  // ===========================================================================
  // Read side, one beat register per port
  // ===========================================================================

  logic  [NUM_PORT-1:0] prd_valid_r;
  beat_t [NUM_PORT-1:0] prd_beat_r;
  logic  [NUM_PORT-1:0] take;
  logic  [NUM_PORT-1:0] take_open;
  logic  [NUM_PORT-1:0] port_restart;

  // A port other than DMA_TO holds one bank, the one its select names, so its
  // restart is picked by that select
  always_comb begin
    port_restart = '0;
    for (int p = 0; p < NUM_PORT; p++) begin
      if (p != int'(PORT_DMA_TO)) port_restart[p] = i_port_conn[p] && i_restart[port_sel[p]];
    end
    for (int b = 0; b < BANKS; b++) begin
      if (i_restart[b] && i_bank_conn[b] && (i_bank_port[b] == PORT_DMA_TO)) begin
        port_restart[PORT_DMA_TO] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PORT; p++) begin
      take_open[p] = i_port_conn[p] && i_rd_valid[port_sel[p]] &&
                     (!prd_valid_r[p] || i_strm_req[p].rd_ready);
      take[p] = take_open[p] && !i_restart[port_sel[p]];
    end

    // The pop leaves out the restart, which clears the bank FIFO anyway, so
    // the load and kill decode stays off the bank count adder
    o_rd_pop = '0;
    for (int b = 0; b < BANKS; b++) begin
      o_rd_pop[b] = i_bank_conn[b] && take_open[i_bank_port[b]] &&
                    (i_port_bank[i_bank_port[b]] == BANK_W'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prd_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORT; p++) begin
        if (port_restart[p] || !i_port_conn[p]) prd_valid_r[p] <= 1'b0;
        else if (take[p]) prd_valid_r[p] <= 1'b1;
        else if (i_strm_req[p].rd_ready) prd_valid_r[p] <= 1'b0;
      end
    end
  end

  // The beat register takes the pop without the restart, because a restart
  // of the port's bank also clears the port's valid
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORT; p++) begin
      if (take_open[p]) prd_beat_r[p] <= i_rd_beat[port_sel[p]];
    end
  end

  // ===========================================================================
  // Write side, one beat register per bank
  // ===========================================================================

  logic  [BANKS-1:0] wtake;
  logic  [BANKS-1:0] wb_valid_r;
  beat_t [BANKS-1:0] wb_beat_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wtake[b] = i_bank_conn[b] && i_wr_ready[b] && i_strm_req[i_bank_port[b]].wr_valid &&
                 ((i_bank_port[b] != PORT_DMA_TO) || (i_dma_wr_bank == BANK_W'(b)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_valid_r <= '0;
    else wb_valid_r <= wtake & ~i_restart;
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (wtake[b]) begin
        wb_beat_r[b].mask <= i_strm_req[i_bank_port[b]].wr_mask;
        wb_beat_r[b].last <= 1'b0;
        wb_beat_r[b].data <= i_strm_req[i_bank_port[b]].wr_data;
      end
    end
  end

  assign o_wbeat_valid = wb_valid_r;
  assign o_wbeat       = wb_beat_r;

  // ===========================================================================
  // Port responses
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) begin
      logic [BANK_SEL_W-1:0] sel;
      logic                  conn;
      if (p == int'(PORT_DMA_TO)) begin
        sel  = dma_sel;
        conn = i_bank_conn[dma_sel] && (i_bank_port[dma_sel] == PORT_DMA_TO);
      end else begin
        sel  = port_sel[p];
        conn = i_port_conn[p];
      end
      o_strm_rsp[p]          = '0;
      // No beat moves in a cycle in which reset is sampled
      o_strm_rsp[p].rd_valid = prd_valid_r[p] && i_rst_n;
      o_strm_rsp[p].rd_mask  = prd_beat_r[p].mask;
      o_strm_rsp[p].rd_data  = prd_beat_r[p].data;
      o_strm_rsp[p].rd_last  = prd_beat_r[p].last;
      o_strm_rsp[p].wr_ready = conn && i_wr_ready[sel] && i_rst_n;
      o_strm_rsp[p].wr_last  = conn && i_wr_last[sel];
      o_strm_rsp[p].idle     = !conn || (i_idle[sel] && !prd_valid_r[p]);
      o_strm_rsp[p].fault    = conn && i_fault[sel];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORT; p++) begin : g_assert
    // Sampled i_rst_n keeps the start edge out of a one-cycle reset
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_strm_rsp[p].rd_valid && !i_strm_req[p].rd_ready && i_port_conn[p] && !port_restart[p] |=>
        o_strm_rsp[p].rd_valid && $stable(
        o_strm_rsp[p].rd_data
    ) && $stable(
        o_strm_rsp[p].rd_mask
    ));
    a_wr_conn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_strm_req[p].wr_valid && o_strm_rsp[p].wr_ready |-> i_port_conn[p] || (p == int'(PORT_DMA_TO)));
  end
`endif

endmodule
