// =============================================================================
// ak_dma_arb.sv : DMA rank, port, burst and completion arbiters
// =============================================================================

module ak_dma_arb
  import ak_pkg::*;
  import ak_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Heads
    input dma_desc_t [NUM_CTX-1:0] i_head,

    // Port load and drop
    input  logic      [  NUM_CTX-1:0] i_load_cand,
    input  logic      [  NUM_CTX-1:0] i_load_req,
    input  logic      [  NUM_CTX-1:0] i_drop_req,
    output logic      [  NUM_CTX-1:0] o_load_grant,
    output logic      [  NUM_CTX-1:0] o_drop_grant,
    output strm_ctl_t [NUM_DPORT-1:0] o_strm_ctl,
    output logic                      o_owner_valid,
    output logic      [    CTX_W-1:0] o_owner,

    // Bursts
    input  logic   [NUM_CTX-1:0]                  i_ar_req,
    input  logic   [NUM_CTX-1:0]                  i_aw_req,
    input  logic   [NUM_CTX-1:0][    SADDR_W-1:0] i_addr,
    input  logic   [NUM_CTX-1:0][      LEN_W-1:0] i_len,
    input  logic   [NUM_CTX-1:0][BURST_CNT_W-1:0] i_rd_bursts,
    input  logic   [NUM_CTX-1:0][BURST_CNT_W-1:0] i_wr_bursts,
    input  logic                                  i_stop,
    input  logic                                  i_ar_free,
    input  logic                                  i_aw_free,
    input  logic                                  i_wq_free,
    output logic   [NUM_CTX-1:0]                  o_ar_grant,
    output logic   [NUM_CTX-1:0]                  o_aw_grant,
    output burst_t                                o_ar,
    output burst_t                                o_aw,

    // Completion
    input  logic [NUM_CTX-1:0] i_cpl_req,
    input  cpl_t [NUM_CTX-1:0] i_cpl,
    output logic [NUM_CTX-1:0] o_cpl_grant,
    output logic               o_cpl_valid,
    output cpl_t               o_cpl,
    input  logic               i_cpl_ready,

    // Abort requests
    input  logic       [NUM_CTX-1:0] i_abort_req,
    input  abort_req_t [NUM_CTX-1:0] i_abort,
    output logic       [NUM_CTX-1:0] o_abort_grant,
    output abort_req_t               o_abort
);

  // ===========================================================================
  // Rank between heads, registered
  // ===========================================================================

  // before_r[i][j]: head i wins over head j. Every pair is ordered, empty
  // heads included, so that two requests never both win. One subtractor
  // serves each pair, because head j wins over head i exactly when head i
  // does not win over head j.
  logic [NUM_CTX-1:0][NUM_CTX-1:0] before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_r <= '0;
    end else begin
      for (int i = 0; i < NUM_CTX; i++) begin
        before_r[i][i] <= 1'b0;
        for (int j = i + 1; j < NUM_CTX; j++) begin
          logic signed [TIME_W-1:0] diff;
          logic                     earlier;
          logic                     same;
          diff = i_head[i].deadline - i_head[j].deadline;
          // Equal, or exactly half the wrap apart, in the low bits
          same    = (i_head[i].armed == i_head[j].armed) &&
                    (!i_head[i].armed ||
                     (i_head[i].deadline[TIME_W-2:0] == i_head[j].deadline[TIME_W-2:0]));
          earlier = i_head[i].armed && (!i_head[j].armed || (diff < 0));
          before_r[i][j] <= same || earlier;
          before_r[j][i] <= !same && !earlier;
        end
      end
    end
  end

  // Drops need no rank, and the lowest context goes first
  function automatic logic [NUM_CTX-1:0] pick_low(input logic [NUM_CTX-1:0] req);
    logic [NUM_CTX-1:0] grant;
    logic               found;
    grant = '0;
    found = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (req[c] && !found) begin
        grant[c] = 1'b1;
        found    = 1'b1;
      end
    end
    return grant;
  endfunction

  // Deadlines spread over more than half the time wrap can order in a
  // cycle, and then the lowest context goes first
  function automatic logic [NUM_CTX-1:0] pick_rank(input logic [NUM_CTX-1:0] req,
                                                   input logic [NUM_CTX-1:0][NUM_CTX-1:0] order);
    logic [NUM_CTX-1:0] grant;
    for (int c = 0; c < NUM_CTX; c++) begin
      grant[c] = req[c];
      for (int j = 0; j < NUM_CTX; j++) begin
        if (req[j] && order[j][c]) grant[c] = 1'b0;
      end
    end
    if (grant == '0) grant = pick_low(req);
    return grant;
  endfunction

  function automatic logic [CTX_W-1:0] index_of(input logic [NUM_CTX-1:0] onehot);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (onehot[c]) index = CTX_W'(c);
    end
    return index;
  endfunction

  // ===========================================================================
  // Port load and drop, one pulse per port per cycle
  // ===========================================================================

  logic [NUM_CTX-1:0] to_bank;
  logic [NUM_CTX-1:0] drop_to;
  logic [NUM_CTX-1:0] drop_from;
  logic [NUM_CTX-1:0] pick_to;
  logic [NUM_CTX-1:0] pick_from;
  logic [NUM_CTX-1:0] load_to;
  logic [NUM_CTX-1:0] load_from;
  logic               drop_to_any;
  logic               drop_from_any;
  logic               owner_valid_r;
  logic [  CTX_W-1:0] owner_r;

  // Loads are ranked among heads that wait for a port whether or not a kill
  // names them, and a killed winner then loads nothing. Kill and drop
  // requests only gate the pulses and choose the drop's bank, so that they
  // stay off the descriptor mux.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      to_bank[c] = i_head[c].desc.dir == DIR_WRITE;
    end
    drop_to       = pick_low(i_drop_req & to_bank);
    drop_from     = pick_low(i_drop_req & ~to_bank);
    drop_to_any   = (i_drop_req & to_bank) != '0;
    drop_from_any = (i_drop_req & ~to_bank) != '0;
    pick_to       = pick_rank(i_load_cand & to_bank, before_r);
    pick_from     = owner_valid_r ? '0 : pick_rank(i_load_cand & ~to_bank, before_r);
    load_to       = drop_to_any ? '0 : pick_to & i_load_req;
    load_from     = drop_from_any ? '0 : pick_from & i_load_req;
  end

  assign o_load_grant = load_to | load_from;
  assign o_drop_grant = drop_to | drop_from;

  // Bank of the head whose drop is granted
  function automatic logic [BANK_W-1:0] drop_bank(input logic [NUM_CTX-1:0] grant);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      bank = bank | (i_head[c].desc.bank & {BANK_W{grant[c]}});
    end
    return bank;
  endfunction

  strm_ctl_t [NUM_DPORT-1:0] ctl_nxt;
  strm_ctl_t [NUM_DPORT-1:0] ctl_r;

  // A drop carries only its bank, which is all that the memory unit reads
  // from a drop
  always_comb begin
    logic [CTX_W-1:0] to_ctx;
    logic [CTX_W-1:0] from_ctx;
    to_ctx                   = index_of(pick_to);
    from_ctx                 = index_of(pick_from);
    ctl_nxt                  = '0;
    ctl_nxt[DPORT_TO].load   = (load_to != '0) && !i_head[to_ctx].fast;
    ctl_nxt[DPORT_TO].drop   = drop_to_any;
    ctl_nxt[DPORT_FROM].load = (load_from != '0) && !i_head[from_ctx].fast;
    ctl_nxt[DPORT_FROM].drop = drop_from_any;
    if (drop_to_any) begin
      ctl_nxt[DPORT_TO].desc.bank = drop_bank(drop_to);
    end else begin
      ctl_nxt[DPORT_TO].desc = i_head[to_ctx].desc;
    end
    if (drop_from_any) begin
      ctl_nxt[DPORT_FROM].desc.bank = drop_bank(drop_from);
    end else begin
      ctl_nxt[DPORT_FROM].desc = i_head[from_ctx].desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r         <= '0;
      owner_valid_r <= 1'b0;
      owner_r       <= '0;
    end else begin
      ctl_r <= ctl_nxt;
      if (load_from != '0) begin
        owner_valid_r <= 1'b1;
        owner_r       <= index_of(pick_from);
      end else if (drop_from != '0 && drop_from[owner_r]) begin
        owner_valid_r <= 1'b0;
      end
    end
  end

  // Pulses are held low in the cycle in which reset is sampled
  always_comb begin
    o_strm_ctl = ctl_r;
    for (int p = 0; p < NUM_DPORT; p++) begin
      o_strm_ctl[p].load = ctl_r[p].load && i_rst_n;
      o_strm_ctl[p].drop = ctl_r[p].drop && i_rst_n;
    end
  end

  assign o_owner_valid = owner_valid_r;
  assign o_owner       = owner_r;

  // ===========================================================================
  // Bursts
  // ===========================================================================

  logic [BURST_CNT_W+2:0] rd_total;
  logic [BURST_CNT_W+2:0] wr_total;
  logic                   ar_ok;
  logic                   aw_ok;

  always_comb begin
    rd_total = '0;
    wr_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_total = rd_total + (BURST_CNT_W + 3)'(i_rd_bursts[c]);
      wr_total = wr_total + (BURST_CNT_W + 3)'(i_wr_bursts[c]);
    end
  end

  assign ar_ok = !i_stop && i_ar_free && (rd_total < (BURST_CNT_W + 3)'(MAX_BURSTS));
  assign aw_ok = !i_stop && i_aw_free && i_wq_free && (wr_total < (BURST_CNT_W + 3)'(MAX_BURSTS));
  assign o_ar_grant = ar_ok ? pick_rank(i_ar_req, before_r) : '0;
  assign o_aw_grant = aw_ok ? pick_low(i_aw_req) : '0;

  always_comb begin
    logic [CTX_W-1:0] ar_ctx;
    logic [CTX_W-1:0] aw_ctx;
    ar_ctx     = index_of(o_ar_grant);
    aw_ctx     = index_of(o_aw_grant);
    o_ar.valid = o_ar_grant != '0;
    o_ar.id    = ar_ctx;
    o_ar.addr  = i_addr[ar_ctx];
    o_ar.len   = i_len[ar_ctx];
    o_aw.valid = o_aw_grant != '0;
    o_aw.id    = aw_ctx;
    o_aw.addr  = i_addr[aw_ctx];
    o_aw.len   = i_len[aw_ctx];
  end

  // ===========================================================================
  // Completion register
  // ===========================================================================

  logic cpl_valid_r;
  cpl_t cpl_r;
  logic cpl_free;

  assign cpl_free    = !cpl_valid_r || i_cpl_ready;
  assign o_cpl_grant = cpl_free ? pick_low(i_cpl_req) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
      cpl_r       <= '0;
    end else if (cpl_free) begin
      cpl_valid_r <= o_cpl_grant != '0;
      cpl_r       <= i_cpl[index_of(o_cpl_grant)];
    end
  end

  assign o_cpl_valid = cpl_valid_r && i_rst_n;
  assign o_cpl       = cpl_r;

  // ===========================================================================
  // Abort requests, one per cycle
  // ===========================================================================

  abort_req_t abort_r;

  assign o_abort_grant = pick_low(i_abort_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= '0;
    end else begin
      abort_r       <= i_abort[index_of(o_abort_grant)];
      abort_r.valid <= o_abort_grant != '0;
    end
  end

  assign o_abort = abort_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // An abort request waits behind lower contexts only, so at most seven cycles
  int unsigned abort_wait[NUM_CTX];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || !i_abort_req[c] || o_abort_grant[c]) abort_wait[c] <= 0;
      else abort_wait[c] <= abort_wait[c] + 1;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_abort_wait
    a_abort_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_wait[c] < NUM_CTX);
  end

  a_one_owner_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_aw_req));
  a_aw_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw.valid |-> owner_valid_r && (o_aw.id == owner_r));
  a_grants_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_ar_grant
  ) && $onehot0(
      load_to
  ) && $onehot0(
      load_from
  ) && $onehot0(
      o_cpl_grant
  ));
  a_no_load_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_strm_ctl[DPORT_TO].load && o_strm_ctl[DPORT_TO].drop) &&
    !(o_strm_ctl[DPORT_FROM].load && o_strm_ctl[DPORT_FROM].drop));
  // Sampled i_rst_n keeps the start edge of the held checks out of a
  // one-cycle reset, which disable iff misses when the reset is driven at the
  // clock edge
  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_rd_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_total <= (BURST_CNT_W + 3)'(MAX_BURSTS));
  a_wr_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_total <= (BURST_CNT_W + 3)'(MAX_BURSTS));
`endif

endmodule
