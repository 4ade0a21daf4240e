// =============================================================================
// ak_dma_wr.sv : DMA write address, write data and write response
// =============================================================================

module ak_dma_wr
  import ak_pkg::*;
  import ak_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write address
    input  burst_t                  i_aw,
    output logic                    o_aw_free,
    output logic                    o_wq_free,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic   [  AXI_ID_W-1:0] o_axi_awid,
    output logic   [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic   [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic   [           2:0] o_axi_awsize,
    output logic   [           1:0] o_axi_awburst,

    // Write data
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,

    // Write response
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    // Contexts
    input  logic [NUM_CTX-1:0] i_owed,
    input  logic [NUM_CTX-1:0] i_stop,
    output rsp_t               o_b,
    input  logic               i_owner_valid,
    input  logic [  CTX_W-1:0] i_owner,
    input  logic               i_owner_run,
    output logic [NUM_CTX-1:0] o_bank_done,
    output logic [NUM_CTX-1:0] o_wr_fault,

    // From-bank stream port
    output strm_req_t o_strm_req,
    input  strm_rsp_t i_strm_rsp,

    // Status
    output logic o_busy
);

  // ===========================================================================
  // Write address register and burst queue
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [LEN_W-1:0] len;
  } wburst_t;

  localparam int unsigned QPTR_W = $clog2(WQ_DEPTH);

  logic                   aw_valid_r;
  burst_t                 aw_r;
  wburst_t [WQ_DEPTH-1:0] wq_r;
  logic    [WQ_DEPTH-1:0] wq_live_r;
  logic    [  QPTR_W-1:0] wq_rd_r;
  logic    [  QPTR_W-1:0] wq_wr_r;
  logic    [    QPTR_W:0] wq_count_r;

  assign o_aw_free = !aw_valid_r || i_axi_awready;
  assign o_wq_free = wq_count_r < (QPTR_W + 1)'(WQ_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_r       <= '0;
    end else if (o_aw_free) begin
      aw_valid_r <= i_aw.valid;
      if (i_aw.valid) aw_r <= i_aw;
    end
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awid    = AXI_ID_W'(aw_r.id);
  assign o_axi_awaddr  = {aw_r.addr, 4'd0};
  assign o_axi_awlen   = AXI_LEN_W'(aw_r.len - 1'b1);
  assign o_axi_awsize  = AXI_SIZE_16;
  assign o_axi_awburst = AXI_BURST_INCR;

  // ===========================================================================
  // Bank beat buffer
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [NUM_LANE-1:0]   mask;
    logic [AXI_DATA_W-1:0] data;
  } wbeat_t;

  localparam int unsigned BPTR_W = $clog2(WBUF_DEPTH);

  wbeat_t [WBUF_DEPTH-1:0] wbuf_r;
  logic   [WBUF_DEPTH-1:0] wb_live_r;
  logic   [    BPTR_W-1:0] wb_rd_r;
  logic   [    BPTR_W-1:0] wb_wr_r;
  logic   [      BPTR_W:0] wb_count_r;
  logic                    last_seen_r;

  logic                    bank_take;
  logic                    buf_push;
  logic                    buf_pop;

  always_comb begin
    o_strm_req = '0;
    o_strm_req.rd_ready = i_owner_valid && i_owner_run && i_rst_n &&
                          (wb_count_r < (BPTR_W + 1)'(WBUF_DEPTH));
  end

  assign bank_take = i_strm_rsp.rd_valid && o_strm_req.rd_ready;
  assign buf_push  = bank_take;

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic                     w_valid_r;
  logic    [AXI_DATA_W-1:0] w_data_r;
  logic    [AXI_STRB_W-1:0] w_strb_r;
  logic                     w_last_r;
  logic    [     LEN_W-1:0] w_beat_r;

  wburst_t                  wq_head;
  wbeat_t                   buf_head;
  logic                     wq_valid;
  logic                     buf_valid;
  logic                     buf_dead;
  logic                     live_beat;
  logic                     zero_beat;
  logic                     w_open;
  logic                     w_load;
  logic                     w_end;

  assign wq_head   = wq_r[wq_rd_r];
  assign buf_head  = wbuf_r[wb_rd_r];
  assign wq_valid  = wq_count_r != '0;
  assign buf_valid = wb_count_r != '0;
  assign buf_dead  = buf_valid && (!wb_live_r[wb_rd_r] || i_stop[buf_head.ctx]);
  assign live_beat = wq_valid && wq_live_r[wq_rd_r] && !i_stop[wq_head.ctx];
  assign zero_beat = wq_valid && !live_beat;
  assign w_open    = !w_valid_r || i_axi_wready;
  assign w_load    = w_open && (zero_beat || (live_beat && buf_valid && !buf_dead));
  assign w_end     = w_load && (w_beat_r == wq_head.len - 1'b1);
  assign buf_pop   = buf_dead || (w_load && live_beat);

  function automatic logic [AXI_STRB_W-1:0] strobes(input logic [NUM_LANE-1:0] mask);
    logic [AXI_STRB_W-1:0] strb;
    for (int lane = 0; lane < NUM_LANE; lane++) strb[4*lane+:4] = {4{mask[lane]}};
    return strb;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_strb_r  <= '0;
      w_last_r  <= 1'b0;
      w_beat_r  <= '0;
    end else begin
      if (w_open) w_valid_r <= w_load;
      if (w_load) begin
        w_strb_r <= live_beat ? strobes(buf_head.mask) : '0;
        w_last_r <= w_end;
        w_beat_r <= w_end ? '0 : w_beat_r + 1'b1;
      end
    end
  end

  // Zero-strobe beats carry zero data
  always_ff @(posedge i_clk) begin
    if (w_load) w_data_r <= live_beat ? buf_head.data : '0;
  end

  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = w_strb_r;
  assign o_axi_wlast  = w_last_r;

  // ===========================================================================
  // Queue and buffer pointers
  // ===========================================================================

  logic wq_push;

  assign wq_push = i_aw.valid && o_aw_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_rd_r     <= '0;
      wq_wr_r     <= '0;
      wq_count_r  <= '0;
      wb_rd_r     <= '0;
      wb_wr_r     <= '0;
      wb_count_r  <= '0;
      last_seen_r <= 1'b0;
      o_bank_done <= '0;
      o_wr_fault  <= '0;
      wq_live_r   <= '0;
      wb_live_r   <= '0;
    end else begin
      wq_count_r <= wq_count_r + (QPTR_W + 1)'(wq_push) - (QPTR_W + 1)'(w_end);
      if (w_end) wq_rd_r <= wq_rd_r + 1'b1;
      if (wq_push) wq_wr_r <= wq_wr_r + 1'b1;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (i_stop[wq_r[e].ctx]) wq_live_r[e] <= 1'b0;
      end
      if (wq_push) wq_live_r[wq_wr_r] <= !i_stop[i_aw.id];

      wb_count_r <= wb_count_r + (BPTR_W + 1)'(buf_push) - (BPTR_W + 1)'(buf_pop);
      if (buf_pop) wb_rd_r <= wb_rd_r + 1'b1;
      if (buf_push) wb_wr_r <= wb_wr_r + 1'b1;
      for (int e = 0; e < WBUF_DEPTH; e++) begin
        if (i_stop[wbuf_r[e].ctx]) wb_live_r[e] <= 1'b0;
      end
      if (buf_push) wb_live_r[wb_wr_r] <= !i_stop[i_owner];

      // End of the owner's bank stream, once the port is idle
      o_bank_done <= '0;
      o_wr_fault  <= '0;
      if (!i_owner_valid || i_stop[i_owner]) begin
        last_seen_r <= 1'b0;
      end else if (bank_take && i_strm_rsp.rd_last) begin
        last_seen_r <= 1'b1;
      end else if (last_seen_r && i_strm_rsp.idle) begin
        last_seen_r          <= 1'b0;
        o_bank_done[i_owner] <= 1'b1;
      end
      if (i_owner_valid && i_owner_run && !i_stop[i_owner] && i_strm_rsp.fault) begin
        o_wr_fault[i_owner] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_push) begin
      wq_r[wq_wr_r].ctx <= i_aw.id;
      wq_r[wq_wr_r].len <= i_aw.len;
    end
    if (buf_push) begin
      wbuf_r[wb_wr_r].ctx  <= i_owner;
      wbuf_r[wb_wr_r].mask <= i_strm_rsp.rd_mask;
      wbuf_r[wb_wr_r].data <= i_strm_rsp.rd_data;
    end
  end

  // ===========================================================================
  // Write response, matched to an owed count first
  // ===========================================================================

  // Responses need no buffer, so one is taken in every cycle out of reset
  assign o_axi_bready = i_rst_n;

  always_comb begin
    o_b       = '0;
    o_b.valid = i_axi_bvalid && o_axi_bready;
    o_b.id    = i_axi_bid[CTX_W-1:0];
    o_b.owed  = i_owed[i_axi_bid[CTX_W-1:0]];
    o_b.last  = 1'b1;
    o_b.err   = i_axi_bresp[1];
  end

  // OKAY and EXOKAY are both success, and the port's write side is unused
  logic unused_wr;
  assign unused_wr = ^{i_axi_bresp[0], aw_r.valid, i_strm_rsp.wr_ready, i_strm_rsp.wr_last};

  // Bank beats waiting for a burst that is not yet issued are no AXI traffic
  assign o_busy = aw_valid_r || (wq_count_r != '0) || w_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count_r <= (QPTR_W + 1)'(WQ_DEPTH));
  a_wq_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wq_push |-> wq_count_r < (QPTR_W + 1)'(WQ_DEPTH));
  a_wbuf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r <= (BPTR_W + 1)'(WBUF_DEPTH));
  // A live burst takes the beats of its own context
  a_wbeat_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_load && live_beat |-> buf_head.ctx == wq_head.ctx);
  // Sampled i_rst_n keeps the start edge of the held checks out of a
  // one-cycle reset, which disable iff misses when the reset is driven at the
  // clock edge
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ) && $stable(
      o_axi_awid
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));
  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_b.valid |-> i_axi_bid[AXI_ID_W-1] == 1'b0);
`endif

endmodule
