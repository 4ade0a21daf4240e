// =============================================================================
// ak_dma_rd.sv : DMA read address, read data and bank write stage
// =============================================================================

module ak_dma_rd
  import ak_pkg::*;
  import ak_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read address
    input  burst_t                  i_ar,
    output logic                    o_ar_free,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    output logic   [  AXI_ID_W-1:0] o_axi_arid,
    output logic   [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic   [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic   [           2:0] o_axi_arsize,
    output logic   [           1:0] o_axi_arburst,

    // Read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Contexts
    input  logic [NUM_CTX-1:0]               i_owed,
    input  logic [NUM_CTX-1:0]               i_stop,
    output rsp_t                             o_r,
    input  logic [NUM_CTX-1:0][  BANK_W-1:0] i_bank,
    input  logic [NUM_CTX-1:0][NUM_LANE-1:0] i_last_mask,
    input  logic [NUM_CTX-1:0]               i_rx_one,
    output logic [NUM_CTX-1:0]               o_rx_load,
    output logic [NUM_CTX-1:0]               o_rd_done,
    output logic [NUM_CTX-1:0]               o_rd_fault,

    // To-bank stream port
    output strm_req_t              o_strm_req,
    input  strm_rsp_t              i_strm_rsp,
    output logic      [BANK_W-1:0] o_wr_bank,

    // Status
    output logic o_busy
);

  // ===========================================================================
  // Read address register
  // ===========================================================================

  logic   ar_valid_r;
  burst_t ar_r;

  assign o_ar_free = !ar_valid_r || i_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r       <= '0;
    end else if (o_ar_free) begin
      ar_valid_r <= i_ar.valid;
      if (i_ar.valid) ar_r <= i_ar;
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid    = AXI_ID_W'(ar_r.id);
  assign o_axi_araddr  = {ar_r.addr, 4'd0};
  assign o_axi_arlen   = AXI_LEN_W'(ar_r.len - 1'b1);
  assign o_axi_arsize  = AXI_SIZE_16;
  assign o_axi_arburst = AXI_BURST_INCR;

  // ===========================================================================
  // Read data, matched to an owed count first
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [AXI_DATA_W-1:0] data;
  } rbeat_t;

  localparam int unsigned RPTR_W = $clog2(RBUF_DEPTH);

  rbeat_t [RBUF_DEPTH-1:0] rbuf_r;
  logic   [RBUF_DEPTH-1:0] rlive_r;
  logic   [    RPTR_W-1:0] rd_ptr_r;
  logic   [    RPTR_W-1:0] wr_ptr_r;
  logic   [      RPTR_W:0] count_r;
  logic                    rready_r;

  logic                    take;
  logic   [     CTX_W-1:0] rid;
  logic                    push;
  logic                    pop;

  assign o_axi_rready = rready_r && i_rst_n;
  assign take         = i_axi_rvalid && o_axi_rready;
  assign rid          = i_axi_rid[CTX_W-1:0];

  always_comb begin
    o_r       = '0;
    o_r.valid = take;
    o_r.id    = rid;
    o_r.owed  = i_owed[rid];
    o_r.last  = i_axi_rlast;
    o_r.err   = i_axi_rresp[1];
  end

  assign push = take && !i_owed[rid] && !i_axi_rresp[1] && !i_stop[rid];

  // ===========================================================================
  // Bank write stage
  // ===========================================================================

  logic                    s2_valid_r;
  logic                    s2_check_r;
  logic                    s2_last_r;
  logic   [     CTX_W-1:0] s2_ctx_r;
  logic   [    BANK_W-1:0] s2_bank_r;
  logic   [  NUM_LANE-1:0] s2_mask_r;
  logic   [AXI_DATA_W-1:0] s2_data_r;

  rbeat_t                  head;
  logic                    head_live;
  logic                    head_valid;
  logic                    s2_taken;
  logic                    s2_open;
  logic                    s2_load;
  logic                    s2_stop;

  // The stage acts on a stop one cycle late, because a stop can come from
  // the response inputs of the same cycle. A beat that it takes in the cycle
  // of the stop is held off the port and discarded in the next one.
  logic   [   NUM_CTX-1:0] stopped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stopped_r <= '0;
    else stopped_r <= i_stop;
  end

  assign head       = rbuf_r[rd_ptr_r];
  assign head_live  = rlive_r[rd_ptr_r];
  assign head_valid = count_r != '0;
  assign s2_taken   = s2_valid_r && !stopped_r[s2_ctx_r] && i_strm_rsp.wr_ready;
  assign s2_stop    = (s2_valid_r || s2_check_r) && stopped_r[s2_ctx_r];
  assign s2_open    = !s2_check_r && (!s2_valid_r || (s2_taken && !s2_last_r) || s2_stop);
  assign s2_load    = head_valid && head_live && !stopped_r[head.ctx] && s2_open;
  assign pop        = head_valid && (!head_live || stopped_r[head.ctx] || s2_load);

  always_comb begin
    o_rx_load = '0;
    if (s2_load) o_rx_load[head.ctx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_check_r <= 1'b0;
      s2_last_r  <= 1'b0;
      s2_ctx_r   <= '0;
      s2_bank_r  <= '0;
      s2_mask_r  <= '0;
      o_rd_done  <= '0;
      o_rd_fault <= '0;
    end else begin
      o_rd_done  <= '0;
      o_rd_fault <= '0;

      if (s2_load) begin
        s2_valid_r <= 1'b1;
        s2_check_r <= 1'b0;
        s2_ctx_r   <= head.ctx;
        s2_bank_r  <= i_bank[head.ctx];
        s2_last_r  <= i_rx_one[head.ctx];
        s2_mask_r  <= i_rx_one[head.ctx] ? i_last_mask[head.ctx] : {NUM_LANE{1'b1}};
      end else if (s2_stop) begin
        s2_valid_r <= 1'b0;
        s2_check_r <= 1'b0;
      end else if (s2_taken) begin
        s2_valid_r <= 1'b0;
        s2_check_r <= s2_last_r;
      end else if (s2_check_r && !i_strm_rsp.fault && i_strm_rsp.idle) begin
        s2_check_r          <= 1'b0;
        o_rd_done[s2_ctx_r] <= 1'b1;
      end

      // A faulted bank takes no more beats, so the stage waits for the stop
      if ((s2_valid_r || s2_check_r) && !s2_stop && i_strm_rsp.fault) begin
        o_rd_fault[s2_ctx_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_load) s2_data_r <= head.data;
  end

  always_comb begin
    o_strm_req          = '0;
    // A stop in this cycle comes from the AXI inputs, so it is kept off the
    // port. The beat then still reaches the stopped descriptor's own bank.
    o_strm_req.wr_valid = s2_valid_r && !stopped_r[s2_ctx_r] && i_rst_n;
    o_strm_req.wr_mask  = s2_mask_r;
    o_strm_req.wr_data  = s2_data_r;
  end

  assign o_wr_bank = s2_bank_r;

  // ===========================================================================
  // Read buffer
  // ===========================================================================

  logic [RPTR_W:0] count_nxt;

  assign count_nxt = count_r + (RPTR_W + 1)'(push) - (RPTR_W + 1)'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
      rready_r <= 1'b1;
      rlive_r  <= '0;
    end else begin
      count_r  <= count_nxt;
      rready_r <= count_nxt < (RPTR_W + 1)'(RBUF_DEPTH);
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      for (int e = 0; e < RBUF_DEPTH; e++) begin
        if (i_stop[rbuf_r[e].ctx]) rlive_r[e] <= 1'b0;
      end
      if (push) rlive_r[wr_ptr_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      rbuf_r[wr_ptr_r].ctx  <= rid;
      rbuf_r[wr_ptr_r].data <= i_axi_rdata;
    end
  end

  // OKAY and EXOKAY are both success, and the port's read side is unused
  logic unused_rd;
  assign unused_rd = ^{i_axi_rresp[0], ar_r.valid, i_strm_rsp.rd_valid, i_strm_rsp.rd_mask,
                       i_strm_rsp.rd_data, i_strm_rsp.rd_last, i_strm_rsp.wr_last};

  assign o_busy = (count_r != '0) || s2_valid_r || s2_check_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rbuf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (RPTR_W + 1)'(RBUF_DEPTH));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < (RPTR_W + 1)'(RBUF_DEPTH));
  a_rid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_axi_rid[AXI_ID_W-1] == 1'b0);
  // Sampled i_rst_n keeps the start edge of the held checks out of a
  // one-cycle reset, which disable iff misses when the reset is driven at the
  // clock edge
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ) && $stable(
      o_axi_arid
  ));
  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_check_r |-> !o_strm_req.wr_valid);
`endif

endmodule
