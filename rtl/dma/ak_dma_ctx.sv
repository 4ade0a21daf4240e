// =============================================================================
// ak_dma_ctx.sv : DMA descriptor queue and head of one context
// =============================================================================

module ak_dma_ctx
  import ak_pkg::*;
  import ak_dma_pkg::*;
#(
    parameter int unsigned CTX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue input
    input  logic      i_enq,
    input  dma_desc_t i_enq_desc,
    output logic      o_ready,
    output logic      o_empty,

    // Tickets and kill
    input  bank_stat_t [NUM_BANK-1:0] i_bank_stat,
    input  kill_t                     i_kill,
    output logic                      o_kill_busy,

    // Head, for rank and port control
    output dma_desc_t o_head,
    output logic      o_run,
    output logic      o_load_cand,
    output logic      o_load_req,
    output logic      o_drop_req,
    input  logic      i_load_grant,
    input  logic      i_drop_grant,

    // Bursts
    output logic                   o_ar_req,
    output logic                   o_aw_req,
    output logic [    SADDR_W-1:0] o_addr,
    output logic [      LEN_W-1:0] o_len,
    input  logic                   i_ar_grant,
    input  logic                   i_aw_grant,
    output logic [BURST_CNT_W-1:0] o_rd_bursts,
    output logic [BURST_CNT_W-1:0] o_wr_bursts,
    output logic                   o_owed_rd,
    output logic                   o_owed_wr,
    output logic                   o_rd_any,
    output logic                   o_wr_any,

    // Read side
    input  rsp_t i_r,
    input  logic i_rx_load,
    output logic o_rx_one,
    input  logic i_rd_done,
    input  logic i_rd_fault,

    // Write side
    input rsp_t i_b,
    input logic i_wr_bank_done,
    input logic i_wr_fault,

    // Stop of the running head, this cycle
    output logic o_stop,

    // Completion and abort request
    output logic       o_cpl_req,
    output cpl_t       o_cpl,
    input  logic       i_cpl_grant,
    output logic       o_abort_req,
    output abort_req_t o_abort,
    input  logic       i_abort_grant
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                          slot_valid_r;
  dma_desc_t                     slot_r;
  logic                          ready_r;

  head_e                         state_r;
  dma_desc_t                     head_r;
  cpl_status_e                   status_r;
  logic                          served_r;
  logic                          bank_done_r;
  logic        [    SADDR_W-1:0] addr_r;
  logic        [     BEAT_W-1:0] req_left_r;
  logic        [     BEAT_W-1:0] rx_left_r;
  logic        [  LIVE_RD_W-1:0] rd_beats_r;
  logic        [BURST_CNT_W-1:0] rd_bursts_r;
  logic        [BURST_CNT_W-1:0] wr_bursts_r;
  logic        [  OWED_RD_W-1:0] owed_rd_r;
  logic        [  OWED_WR_W-1:0] owed_wr_r;
  logic                          abort_pend_r;
  logic        [            1:0] settle_r;
  abort_req_t                    abort_r;

  logic                          to_bank;
  logic                          kill_head;
  logic                          kill_slot;
  logic                          running;

  assign to_bank   = head_r.desc.dir == DIR_WRITE;
  assign running   = (state_r == HS_RUN) || (state_r == HS_DROP) || (state_r == HS_RESP);
  assign kill_head = (state_r != HS_EMPTY) && i_kill.valid && i_kill.groups[head_r.group];
  assign kill_slot = slot_valid_r && i_kill.valid && i_kill.groups[slot_r.group];

  // ak_mem loaded the port of a fast descriptor at its issue, so one killed
  // in the slot still becomes the head to drop that port
  logic kill_fast;
  assign kill_fast = kill_slot && slot_r.fast && slot_r.has_bank && (state_r == HS_EMPTY);

  // A killed head that holds a port asks for its drop in the first kill
  // cycle, because eight heads on the to-bank port drop one per cycle.
  logic holds_port;
  assign holds_port = (state_r == HS_RUN) || (state_r == HS_SETTLE) || (state_r == HS_DROP) ||
                      (state_r == HS_KDROP) || ((state_r == HS_WAIT) && head_r.fast);

  // ===========================================================================
  // Burst length, cut at the 4 KB page
  // ===========================================================================

  logic [BEAT_W-1:0] page_left;
  logic [ LEN_W-1:0] len;

  always_comb begin
    page_left = BEAT_W'(PAGE_BEATS) - BEAT_W'(addr_r[7:0]);
    len       = LEN_W'(MAX_LEN);
    if (req_left_r < BEAT_W'(len)) len = LEN_W'(req_left_r);
    if (page_left < BEAT_W'(len)) len = LEN_W'(page_left);
  end

  // ===========================================================================
  // Stop: kill, bank fault or error response of the running head
  // ===========================================================================

  logic err_r;
  logic err_b;
  logic stop;

  assign err_r = i_r.valid && !i_r.owed && i_r.err;
  assign err_b = i_b.valid && !i_b.owed && i_b.err;
  assign stop  = running && (status_r == CST_DONE) &&
                 (kill_head || i_rd_fault || i_wr_fault || err_r || err_b);

  // ===========================================================================
  // Head sequencing
  // ===========================================================================

  logic        take_slot;
  head_e       state_nxt;
  cpl_status_e status_nxt;

  always_comb begin
    take_slot  = 1'b0;
    state_nxt  = state_r;
    status_nxt = status_r;

    case (state_r)
      HS_EMPTY: begin
        if (slot_valid_r && !kill_slot) begin
          take_slot  = 1'b1;
          status_nxt = slot_r.refused ? CST_ERROR : CST_DONE;
          state_nxt  = (slot_r.refused && !slot_r.has_bank) ? HS_CPL : HS_WAIT;
        end else if (kill_fast) begin
          take_slot = 1'b1;
          state_nxt = HS_KDROP;
        end
      end
      HS_WAIT: begin
        if (i_load_grant) begin
          state_nxt = (status_r == CST_DONE) ? HS_SETTLE : HS_DROP;
        end
      end
      // The load and the drop of the port's previous bank take effect in
      // ak_mem two cycles later, and until then the port shows that bank
      HS_SETTLE: begin
        if (settle_r == '0) state_nxt = HS_RUN;
      end
      HS_RUN: begin
        if (to_bank ? i_rd_done : (bank_done_r && req_left_r == '0)) begin
          state_nxt = HS_DROP;
        end
      end
      HS_DROP: begin
        if (i_drop_grant) state_nxt = to_bank ? HS_CPL : HS_RESP;
      end
      HS_RESP: begin
        if (wr_bursts_r == '0) state_nxt = HS_CPL;
      end
      HS_CPL: begin
        if (i_cpl_grant) state_nxt = HS_EMPTY;
      end
      HS_KDROP: begin
        if (i_drop_grant) state_nxt = HS_EMPTY;
      end
      default: state_nxt = HS_EMPTY;
    endcase

    // A stopped head drops its port at once and completes without waiting
    if (stop && !kill_head) begin
      status_nxt = (i_rd_fault || i_wr_fault) ? CST_BOUNDS : CST_ABORTED;
      if (state_r == HS_RUN) state_nxt = HS_DROP;
      if (state_r == HS_RESP) state_nxt = HS_CPL;
    end

    // Kill frees the head, keeping only a drop that a loaded port still needs
    if (kill_head) begin
      state_nxt = (holds_port && !i_drop_grant) ? HS_KDROP : HS_EMPTY;
    end
  end

  assign o_load_cand = (state_r == HS_WAIT) && served_r;
  assign o_load_req  = o_load_cand && !kill_head;
  assign o_drop_req  = (state_r == HS_DROP) || (state_r == HS_KDROP) || (kill_head && holds_port);

  // ===========================================================================
  // Burst and response counts
  // ===========================================================================

  logic [  LIVE_RD_W-1:0] rd_beats_nxt;
  logic [BURST_CNT_W-1:0] rd_bursts_nxt;
  logic [BURST_CNT_W-1:0] wr_bursts_nxt;
  logic [  OWED_RD_W-1:0] owed_rd_nxt;
  logic [  OWED_WR_W-1:0] owed_wr_nxt;

  always_comb begin
    rd_beats_nxt  = rd_beats_r;
    rd_bursts_nxt = rd_bursts_r;
    wr_bursts_nxt = wr_bursts_r;
    owed_rd_nxt   = owed_rd_r;
    owed_wr_nxt   = owed_wr_r;

    if (i_ar_grant) begin
      rd_beats_nxt  = rd_beats_nxt + LIVE_RD_W'(len);
      rd_bursts_nxt = rd_bursts_nxt + 1'b1;
    end
    if (i_aw_grant) wr_bursts_nxt = wr_bursts_nxt + 1'b1;

    if (i_r.valid) begin
      if (i_r.owed) begin
        owed_rd_nxt = owed_rd_nxt - 1'b1;
      end else begin
        rd_beats_nxt = rd_beats_nxt - 1'b1;
        if (i_r.last) rd_bursts_nxt = rd_bursts_nxt - 1'b1;
      end
    end
    if (i_b.valid) begin
      if (i_b.owed) owed_wr_nxt = owed_wr_nxt - 1'b1;
      else wr_bursts_nxt = wr_bursts_nxt - 1'b1;
    end

    // What the subordinate still owes a stopped head is discarded by ID
    if (stop) begin
      owed_rd_nxt   = owed_rd_nxt + rd_beats_nxt;
      owed_wr_nxt   = owed_wr_nxt + wr_bursts_nxt;
      rd_beats_nxt  = '0;
      rd_bursts_nxt = '0;
      wr_bursts_nxt = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic slot_valid_nxt;

  always_comb begin
    slot_valid_nxt = slot_valid_r && !take_slot && !kill_slot;
    if (i_enq) slot_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      ready_r      <= 1'b0;
      state_r      <= HS_EMPTY;
      status_r     <= CST_DONE;
      served_r     <= 1'b0;
      bank_done_r  <= 1'b0;
      addr_r       <= '0;
      req_left_r   <= '0;
      rx_left_r    <= '0;
      rd_beats_r   <= '0;
      rd_bursts_r  <= '0;
      wr_bursts_r  <= '0;
      owed_rd_r    <= '0;
      owed_wr_r    <= '0;
      abort_pend_r <= 1'b0;
      abort_r      <= '0;
      settle_r     <= '0;
      head_r       <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      ready_r <= !slot_valid_nxt;
      state_r <= state_nxt;
      status_r <= status_nxt;
      served_r     <= (i_bank_stat[head_r.desc.bank].ticket_serve == head_r.ticket) &&
                      (state_r == HS_WAIT) && !take_slot;
      rd_beats_r <= rd_beats_nxt;
      rd_bursts_r <= rd_bursts_nxt;
      wr_bursts_r <= wr_bursts_nxt;
      owed_rd_r <= owed_rd_nxt;
      owed_wr_r <= owed_wr_nxt;
      settle_r <= (state_r == HS_SETTLE) ? settle_r - 1'b1 : 2'(SETTLE_CYCLES - 1);

      if (take_slot) begin
        head_r      <= slot_r;
        addr_r      <= slot_r.addr;
        req_left_r  <= slot_r.refused ? '0 : slot_r.beats;
        rx_left_r   <= slot_r.beats;
        bank_done_r <= 1'b0;
      end else begin
        if (i_ar_grant || i_aw_grant) begin
          addr_r     <= addr_r + SADDR_W'(len);
          req_left_r <= req_left_r - BEAT_W'(len);
        end
        if (stop) req_left_r <= '0;
        if (i_rx_load) rx_left_r <= rx_left_r - 1'b1;
        if (i_wr_bank_done) bank_done_r <= 1'b1;
      end

      if (i_abort_grant) begin
        abort_pend_r <= 1'b0;
      end
      if (stop && (err_r || err_b) && !kill_head) begin
        abort_pend_r  <= 1'b1;
        abort_r.valid <= 1'b1;
        abort_r.group <= head_r.group;
        abort_r.epoch <= head_r.epoch;
        abort_r.cause <= AC_DMA;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enq) slot_r <= i_enq_desc;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_ready = ready_r;
  assign o_empty = !slot_valid_r && (state_r == HS_EMPTY);
  assign o_run = (state_r == HS_RUN) && (status_r == CST_DONE);
  assign o_head = head_r;
  // Busy after this cycle: a killed slot leaves now, a killed head and a
  // killed fast slot once their drop is granted
  assign o_kill_busy = (kill_head || kill_fast) && (state_nxt != HS_EMPTY);

  assign o_ar_req = (state_r == HS_RUN) && to_bank && (status_r == CST_DONE) &&
                    (req_left_r != '0) && (owed_rd_r < OWED_RD_W'(OWED_RD_MAX));
  assign o_aw_req = (state_r == HS_RUN) && !to_bank && (status_r == CST_DONE) &&
                    (req_left_r != '0) && (owed_wr_r < OWED_WR_W'(OWED_WR_MAX));
  assign o_addr = addr_r;
  assign o_len = len;
  assign o_rd_bursts = rd_bursts_r;
  assign o_wr_bursts = wr_bursts_r;
  assign o_owed_rd = owed_rd_r != '0;
  assign o_owed_wr = owed_wr_r != '0;
  assign o_rd_any = (owed_rd_r != '0) || (rd_beats_r != '0);
  assign o_wr_any = (owed_wr_r != '0) || (wr_bursts_r != '0);
  assign o_rx_one = rx_left_r == BEAT_W'(1);
  assign o_stop = stop;

  assign o_cpl_req = (state_r == HS_CPL) && !kill_head;

  always_comb begin
    o_cpl        = '0;
    o_cpl.unit   = UNIT_DMA;
    o_cpl.ctx    = CTX_W'(CTX);
    o_cpl.group  = head_r.group;
    o_cpl.epoch  = head_r.epoch;
    o_cpl.slot   = head_r.slot;
    o_cpl.status = status_r;
    if (status_r == CST_DONE) o_cpl.result[0] = XLEN'(head_r.words);
  end

  // Responses carry their ID only for the context decode above this module
  logic unused_rsp;
  assign unused_rsp  = ^{i_r.id, i_b.id, i_b.last};

  assign o_abort_req = abort_pend_r;
  assign o_abort     = abort_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enq_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq |-> ready_r);
  a_rd_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_bursts_r <= BURST_CNT_W'(MAX_BURSTS));
  a_wr_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_bursts_r <= BURST_CNT_W'(MAX_BURSTS));
  a_live_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_beats_r <= LIVE_RD_W'(MAX_BURSTS * MAX_LEN));
  // Every response is matched to an owed count or a running burst
  a_r_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r.valid |-> (i_r.owed ? owed_rd_r != '0 : rd_beats_r != '0));
  a_b_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b.valid |-> (i_b.owed ? owed_wr_r != '0 : wr_bursts_r != '0));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ar_grant |-> o_ar_req) and (i_aw_grant |-> o_aw_req));
  a_cpl_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_grant |-> o_cpl_req);
  a_rx_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_load |-> rx_left_r != '0);
  // A fast descriptor is only taken by an idle unit, so its head is free
  a_fast_slot_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r && slot_r.fast |-> state_r == HS_EMPTY);
`endif

endmodule
