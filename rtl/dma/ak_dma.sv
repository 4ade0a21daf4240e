// =============================================================================
// ak_dma.sv : 128-bit AXI4 DMA unit
// =============================================================================

module ak_dma
  import ak_pkg::*;
  import ak_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic                      i_job_valid,
    input  job_t                      i_job,
    output logic                      o_job_ready,
    output logic                      o_idle,
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,

    // Streams to-bank and from-bank
    output strm_req_t [NUM_DPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_DPORT-1:0] i_strm_rsp,
    output strm_ctl_t [NUM_DPORT-1:0] o_strm_ctl,
    output logic      [   BANK_W-1:0] o_wr_bank,

    // Completion
    output logic o_cpl_valid,
    output cpl_t o_cpl,
    input  logic i_cpl_ready,

    // Kill, abort, stop
    input  kill_t      i_kill,
    output logic       o_kill_ack,
    output abort_req_t o_abort,
    input  logic       i_stop,
    output logic       o_axi_idle,

    // AXI4 write address
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,

    // AXI4 write data
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,

    // AXI4 write response
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    // AXI4 read address
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,

    // AXI4 read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  // ===========================================================================
  // Queue input
  // ===========================================================================

  logic      [NUM_CTX-1:0] ready;
  logic      [NUM_CTX-1:0] enq;
  dma_desc_t               enq_desc;

  assign o_job_ready = ready[i_job.ctx] && i_rst_n;

  // Configuration checks
  logic [COUNT_W-1:0] words;
  logic [       12:0] end_offset;

  always_comb begin
    words = (i_job.desc[0].count == '0) ? COUNT_W'(BANK_WORDS) : i_job.desc[0].count;
    end_offset = {1'b0, i_job.param[0][11:0]} + {words, 2'b00};
    enq_desc = '0;
    enq_desc.refused   = (i_job.op != DMA_OP_MOVE) || (i_job.desc_valid != 4'b0001) ||
                         (i_job.param[0][3:0] != 4'd0) ||
                         ((i_job.param[0][31:12] == 20'hF_FFFF) && (end_offset > 13'h1000));
    enq_desc.group = i_job.group;
    enq_desc.epoch = i_job.epoch;
    enq_desc.slot = i_job.slot;
    enq_desc.armed = i_job.armed;
    enq_desc.deadline = i_job.deadline;
    enq_desc.fast = i_job.fast;
    enq_desc.has_bank = i_job.desc_valid[0];
    enq_desc.desc = i_job.desc[0];
    enq_desc.ticket = i_job.ticket[0];
    enq_desc.addr = i_job.param[0][31:4];
    enq_desc.beats = BEAT_W'((words + COUNT_W'(3)) >> 2);
    enq_desc.words = words;
    enq_desc.last_mask = (words[1:0] == 2'd0) ? 4'b1111 :
                         (words[1:0] == 2'd1) ? 4'b0001 :
                         (words[1:0] == 2'd2) ? 4'b0011 : 4'b0111;
  end

  // The unit field is always DMA here, and the other slots and parameters
  // are not used
  logic unused_job;
  assign unused_job = ^{i_job.unit, i_job.desc[NUM_DESC-1:1], i_job.ticket[NUM_DESC-1:1],
                        i_job.param[NUM_PARAM-1:1]};

  always_comb begin
    enq = '0;
    if (i_job_valid && o_job_ready && !(i_kill.valid && i_kill.groups[i_job.group])) begin
      enq[i_job.ctx] = 1'b1;
    end
  end

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic       [NUM_CTX-1:0]                  empty;
  logic       [NUM_CTX-1:0]                  kill_busy;
  dma_desc_t  [NUM_CTX-1:0]                  head;
  logic       [NUM_CTX-1:0]                  load_cand;
  logic       [NUM_CTX-1:0]                  load_req;
  logic       [NUM_CTX-1:0]                  drop_req;
  logic       [NUM_CTX-1:0]                  load_grant;
  logic       [NUM_CTX-1:0]                  drop_grant;
  logic       [NUM_CTX-1:0]                  ar_req;
  logic       [NUM_CTX-1:0]                  aw_req;
  logic       [NUM_CTX-1:0][    SADDR_W-1:0] addr;
  logic       [NUM_CTX-1:0][      LEN_W-1:0] len;
  logic       [NUM_CTX-1:0]                  ar_grant;
  logic       [NUM_CTX-1:0]                  aw_grant;
  logic       [NUM_CTX-1:0][BURST_CNT_W-1:0] rd_bursts;
  logic       [NUM_CTX-1:0][BURST_CNT_W-1:0] wr_bursts;
  logic       [NUM_CTX-1:0]                  owed_rd;
  logic       [NUM_CTX-1:0]                  owed_wr;
  logic       [NUM_CTX-1:0]                  rd_any;
  logic       [NUM_CTX-1:0]                  wr_any;
  rsp_t                                      r_rsp;
  rsp_t                                      b_rsp;
  logic       [NUM_CTX-1:0]                  rx_load;
  logic       [NUM_CTX-1:0]                  rx_one;
  logic       [NUM_CTX-1:0]                  rd_done;
  logic       [NUM_CTX-1:0]                  rd_fault;
  logic       [NUM_CTX-1:0]                  bank_done;
  logic       [NUM_CTX-1:0]                  wr_fault;
  logic       [NUM_CTX-1:0]                  stop;
  logic       [NUM_CTX-1:0]                  run;
  logic       [NUM_CTX-1:0]                  cpl_req;
  cpl_t       [NUM_CTX-1:0]                  cpl;
  logic       [NUM_CTX-1:0]                  cpl_grant;
  logic       [NUM_CTX-1:0]                  abort_req;
  abort_req_t [NUM_CTX-1:0]                  abort;
  logic       [NUM_CTX-1:0]                  abort_grant;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    rsp_t r_ctx;
    rsp_t b_ctx;

    always_comb begin
      r_ctx       = r_rsp;
      r_ctx.valid = r_rsp.valid && (r_rsp.id == CTX_W'(c));
      b_ctx       = b_rsp;
      b_ctx.valid = b_rsp.valid && (b_rsp.id == CTX_W'(c));
    end

    ak_dma_ctx #(
        .CTX(c)
    ) u_ctx (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enq         (enq[c]),
        .i_enq_desc    (enq_desc),
        .o_ready       (ready[c]),
        .o_empty       (empty[c]),
        .i_bank_stat   (i_bank_stat),
        .i_kill        (i_kill),
        .o_kill_busy   (kill_busy[c]),
        .o_head        (head[c]),
        .o_run         (run[c]),
        .o_load_cand   (load_cand[c]),
        .o_load_req    (load_req[c]),
        .o_drop_req    (drop_req[c]),
        .i_load_grant  (load_grant[c]),
        .i_drop_grant  (drop_grant[c]),
        .o_ar_req      (ar_req[c]),
        .o_aw_req      (aw_req[c]),
        .o_addr        (addr[c]),
        .o_len         (len[c]),
        .i_ar_grant    (ar_grant[c]),
        .i_aw_grant    (aw_grant[c]),
        .o_rd_bursts   (rd_bursts[c]),
        .o_wr_bursts   (wr_bursts[c]),
        .o_owed_rd     (owed_rd[c]),
        .o_owed_wr     (owed_wr[c]),
        .o_rd_any      (rd_any[c]),
        .o_wr_any      (wr_any[c]),
        .i_r           (r_ctx),
        .i_rx_load     (rx_load[c]),
        .o_rx_one      (rx_one[c]),
        .i_rd_done     (rd_done[c]),
        .i_rd_fault    (rd_fault[c]),
        .i_b           (b_ctx),
        .i_wr_bank_done(bank_done[c]),
        .i_wr_fault    (wr_fault[c]),
        .o_stop        (stop[c]),
        .o_cpl_req     (cpl_req[c]),
        .o_cpl         (cpl[c]),
        .i_cpl_grant   (cpl_grant[c]),
        .o_abort_req   (abort_req[c]),
        .o_abort       (abort[c]),
        .i_abort_grant (abort_grant[c])
    );
  end

  // ===========================================================================
  // Arbiters
  // ===========================================================================

  burst_t             ar_burst;
  burst_t             aw_burst;
  logic               ar_free;
  logic               aw_free;
  logic               wq_free;
  logic               owner_valid;
  logic   [CTX_W-1:0] owner;

  ak_dma_arb u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head       (head),
      .i_load_cand  (load_cand),
      .i_load_req   (load_req),
      .i_drop_req   (drop_req),
      .o_load_grant (load_grant),
      .o_drop_grant (drop_grant),
      .o_strm_ctl   (o_strm_ctl),
      .o_owner_valid(owner_valid),
      .o_owner      (owner),
      .i_ar_req     (ar_req),
      .i_aw_req     (aw_req),
      .i_addr       (addr),
      .i_len        (len),
      .i_rd_bursts  (rd_bursts),
      .i_wr_bursts  (wr_bursts),
      .i_stop       (i_stop),
      .i_ar_free    (ar_free),
      .i_aw_free    (aw_free),
      .i_wq_free    (wq_free),
      .o_ar_grant   (ar_grant),
      .o_aw_grant   (aw_grant),
      .o_ar         (ar_burst),
      .o_aw         (aw_burst),
      .i_cpl_req    (cpl_req),
      .i_cpl        (cpl),
      .o_cpl_grant  (cpl_grant),
      .o_cpl_valid  (o_cpl_valid),
      .o_cpl        (o_cpl),
      .i_cpl_ready  (i_cpl_ready),
      .i_abort_req  (abort_req),
      .i_abort      (abort),
      .o_abort_grant(abort_grant),
      .o_abort      (o_abort)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic [NUM_CTX-1:0][  BANK_W-1:0] head_bank;
  logic [NUM_CTX-1:0][NUM_LANE-1:0] last_mask;
  logic                             rd_busy;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      head_bank[c] = head[c].desc.bank;
      last_mask[c] = head[c].last_mask;
    end
  end

  ak_dma_rd u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar         (ar_burst),
      .o_ar_free    (ar_free),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_owed       (owed_rd),
      .i_stop       (stop),
      .o_r          (r_rsp),
      .i_bank       (head_bank),
      .i_last_mask  (last_mask),
      .i_rx_one     (rx_one),
      .o_rx_load    (rx_load),
      .o_rd_done    (rd_done),
      .o_rd_fault   (rd_fault),
      .o_strm_req   (o_strm_req[DPORT_TO]),
      .i_strm_rsp   (i_strm_rsp[DPORT_TO]),
      .o_wr_bank    (o_wr_bank),
      .o_busy       (rd_busy)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic wr_busy;

  ak_dma_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aw         (aw_burst),
      .o_aw_free    (aw_free),
      .o_wq_free    (wq_free),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .i_owed       (owed_wr),
      .i_stop       (stop),
      .o_b          (b_rsp),
      .i_owner_valid(owner_valid),
      .i_owner      (owner),
      .i_owner_run  (run[owner]),
      .o_bank_done  (bank_done),
      .o_wr_fault   (wr_fault),
      .o_strm_req   (o_strm_req[DPORT_FROM]),
      .i_strm_rsp   (i_strm_rsp[DPORT_FROM]),
      .o_busy       (wr_busy)
  );

  // ===========================================================================
  // Status and kill acknowledge
  // ===========================================================================

  logic idle_r;
  logic axi_idle_r;
  logic kill_ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r     <= 1'b0;
      axi_idle_r <= 1'b1;
      kill_ack_r <= 1'b0;
    end else begin
      idle_r     <= (&empty) && (enq == '0) && !o_cpl_valid;
      axi_idle_r <= !rd_busy && !wr_busy && !o_axi_arvalid && (rd_any == '0) && (wr_any == '0);
      kill_ack_r <= i_kill.valid && (kill_busy == '0);
    end
  end

  assign o_idle     = idle_r;
  assign o_axi_idle = axi_idle_r;
  assign o_kill_ack = kill_ack_r && i_kill.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Sampled i_rst_n keeps the start edge of the held checks out of a
  // one-cycle reset, which disable iff misses when the reset is driven at the
  // clock edge
  // Valid is held until the handshake, with its payload
  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst}
  ));
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst}
  ));
  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  // Bursts stay inside a 4 KB page and carry the context as ID
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> ({4'd0, o_axi_araddr[11:4]} + {4'd0, o_axi_arlen}) < 12'd256 &&
                      o_axi_arlen < 8'd16 && o_axi_araddr[3:0] == 4'd0);
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> ({4'd0, o_axi_awaddr[11:4]} + {4'd0, o_axi_awlen}) < 12'd256 &&
                      o_axi_awlen < 8'd16 && o_axi_awaddr[3:0] == 4'd0);

  // No transfer is offered or accepted in the cycle in which reset is sampled
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid &&
                                                 !o_axi_rready && !o_axi_bready && !o_job_ready &&
                                                 !o_cpl_valid);

  a_fast_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && o_job_ready && i_job.fast |-> o_idle);

  a_kill_ack_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill_ack |-> i_kill.valid);

  // WLAST on the last beat of each burst, in the order the bursts were offered
  int unsigned aw_lens [$];
  int unsigned w_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_lens.delete();
      w_count <= 0;
    end else begin
      if (u_wr.wq_push) aw_lens.push_back(int'(aw_burst.len));
      if (o_axi_wvalid && i_axi_wready) begin
        a_w_after_aw : assert (aw_lens.size() != 0);
        if (aw_lens.size() != 0) begin
          a_wlast_beat : assert (o_axi_wlast == (w_count + 1 == aw_lens[0]));
          if (o_axi_wlast) begin
            void'(aw_lens.pop_front());
            w_count <= 0;
          end else begin
            w_count <= w_count + 1;
          end
        end
      end
    end
  end

  // Kill acknowledge bound
  int unsigned kill_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_kill.valid || o_kill_ack) kill_cycles <= 0;
    else kill_cycles <= kill_cycles + 1;
  end

  a_kill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_cycles <= KILL_UNIT_MAX);
`endif

endmodule
