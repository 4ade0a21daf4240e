// =============================================================================
// ak_bit_oq.sv : output beat queue toward the OUT port
// =============================================================================

module ak_bit_oq
  import ak_pkg::*;
  import ak_bit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Producer
    input  logic   i_push,
    input  obeat_t i_beat,
    output logic   o_space,

    // OUT port
    input  logic      i_go,
    output strm_req_t o_req,
    input  strm_rsp_t i_rsp,
    output logic      o_empty
);

  obeat_t [OQ_DEPTH-1:0] beat_r;
  logic   [   OQ_AW-1:0] head_r;
  logic   [   OQ_AW-1:0] tail_r;
  logic   [     OQ_AW:0] count_r;

  logic                  pop;

  assign pop = i_go && (count_r != '0) && i_rsp.wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + (OQ_AW + 1)'(i_push) - (OQ_AW + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      beat_r[tail_r] <= i_beat;
    end
  end

  // Four beats can be in the producers' pipelines when space is granted
  assign o_space = count_r <= (OQ_AW + 1)'(OQ_DEPTH - 4);
  assign o_empty = count_r == '0;

  always_comb begin
    o_req          = '0;
    o_req.wr_valid = i_go && (count_r != '0);
    o_req.wr_mask  = beat_r[head_r].mask;
    o_req.wr_data  = beat_r[head_r].data;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused;
  assign unused = ^{i_rsp.rd_valid, i_rsp.rd_mask, i_rsp.rd_data, i_rsp.rd_last, i_rsp.wr_last,
                    i_rsp.idle, i_rsp.fault};

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_push |-> count_r < (OQ_AW + 1)'(OQ_DEPTH) || pop);

  // Sampled i_rst_n keeps the start edge out of a one-cycle reset, which
  // disable iff misses when the reset is driven at the clock edge
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rst_n && o_req.wr_valid && !i_rsp.wr_ready |=> o_req.wr_valid && $stable(
      o_req.wr_data
  ) || !i_go);

endmodule
