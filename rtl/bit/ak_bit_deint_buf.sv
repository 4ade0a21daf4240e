// =============================================================================
// ak_bit_deint_buf.sv : deinterleaver RAMs, crossbar and output beats
// =============================================================================

module ak_bit_deint_buf
  import ak_pkg::*;
  import ak_bit_pkg::*;
  import ak_bit_deint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_start,

    // Write lanes
    input logic                             i_wr_active,
    input logic [BEAT_LLRS-1:0]             i_wr_valid,
    input logic [BEAT_LLRS-1:0][LANE_W-1:0] i_wr_ram,
    input logic [BEAT_LLRS-1:0][RAM_AW-1:0] i_wr_addr,
    input logic [BEAT_LLRS-1:0][ LLR_W-1:0] i_wr_data,

    // Read lanes and the run they belong to
    input logic                             i_rd_valid,
    input logic [BEAT_LLRS-1:0]             i_rd_lane_valid,
    input logic [BEAT_LLRS-1:0][LANE_W-1:0] i_rd_ram,
    input logic [BEAT_LLRS-1:0][RAM_AW-1:0] i_rd_addr,
    input logic [    RUN_W-1:0]             i_rd_adv,
    input logic [   LANE_W-1:0]             i_rd_lane,
    input logic                             i_rd_zero,
    input logic                             i_rd_end,
    input logic                             i_rd_final,

    // Output beats
    output logic   o_push,
    output obeat_t o_beat,
    output logic   o_final
);

  // ===========================================================================
  // Crossbar: each RAM serves the one lane of the run that falls in it
  // ===========================================================================

  logic [NUM_RAM-1:0]             ram_ce;
  logic [NUM_RAM-1:0]             ram_we;
  logic [NUM_RAM-1:0][RAM_AW-1:0] ram_addr;
  logic [NUM_RAM-1:0][ LLR_W-1:0] ram_wdata;
  logic [NUM_RAM-1:0][ LLR_W-1:0] ram_rdata;
  logic [NUM_RAM-1:0][ RUN_W-1:0] ram_hits;

  // Lanes are registered before the crossbar and requests before the RAMs,
  // so a write lands two cycles after its run and a read is one stage deeper.
  logic [NUM_RAM-1:0]             ram_ce_r;
  logic [NUM_RAM-1:0]             ram_we_r;
  logic [NUM_RAM-1:0][RAM_AW-1:0] ram_addr_r;
  logic [NUM_RAM-1:0][ LLR_W-1:0] ram_wdata_r;

  always_comb begin
    for (int b = 0; b < NUM_RAM; b++) begin
      ram_hits[b]  = '0;
      ram_ce[b]    = 1'b0;
      ram_we[b]    = i_wr_active;
      ram_addr[b]  = '0;
      ram_wdata[b] = '0;
      for (int m = 0; m < BEAT_LLRS; m++) begin
        if (i_wr_active) begin
          if (i_wr_valid[m] && (i_wr_ram[m] == LANE_W'(b))) begin
            ram_hits[b]  = ram_hits[b] + 1'b1;
            ram_ce[b]    = 1'b1;
            ram_addr[b]  = i_wr_addr[m];
            ram_wdata[b] = i_wr_data[m];
          end
        end else if (i_rd_lane_valid[m] && (i_rd_ram[m] == LANE_W'(b))) begin
          ram_hits[b] = ram_hits[b] + 1'b1;
          ram_ce[b]   = 1'b1;
          ram_addr[b] = i_rd_addr[m];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ram_we_r    <= ram_we;
    ram_addr_r  <= ram_addr;
    ram_wdata_r <= ram_wdata;
  end

  for (genvar b = 0; b < NUM_RAM; b++) begin : g_ram
    ak_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LLR_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce_r[b]),
        .i_we   (ram_we_r[b]),
        .i_addr (ram_addr_r[b]),
        .i_wdata(ram_wdata_r[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // ===========================================================================
  // Assembly of output beats
  // ===========================================================================

  logic                             pr_valid_r;
  logic [    RUN_W-1:0]             pr_adv_r;
  logic [   LANE_W-1:0]             pr_lane_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] pr_ram_r;
  logic                             pr_zero_r;
  logic                             pr_end_r;
  logic                             pr_final_r;

  logic                             p2_valid_r;
  logic [    RUN_W-1:0]             p2_adv_r;
  logic [   LANE_W-1:0]             p2_lane_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] p2_ram_r;
  logic                             p2_zero_r;
  logic                             p2_end_r;
  logic                             p2_final_r;

  logic [BEAT_LLRS-1:0][ LLR_W-1:0] ob_r;
  logic [BEAT_LLRS-1:0][ LLR_W-1:0] ob_merged;
  logic [    RUN_W-1:0]             lanes_used;

  always_comb begin
    ob_merged = ob_r;
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      logic [LANE_W-1:0] m;
      logic [LANE_W-1:0] ram;
      m   = LANE_W'(lane) - p2_lane_r;
      ram = p2_ram_r[m];
      if (p2_valid_r && (LANE_W'(lane) >= p2_lane_r) && (RUN_W'(m) < p2_adv_r)) begin
        ob_merged[lane] = p2_zero_r ? '0 : ram_rdata[ram];
      end
    end

    lanes_used = RUN_W'(p2_lane_r) + p2_adv_r;
    o_beat     = '0;
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      o_beat.data[lane/4][8*(lane%4)+:8] = llr_byte(ob_merged[lane]);
    end
    for (int w = 0; w < NUM_LANE; w++) begin
      o_beat.mask[w] = RUN_W'(4 * w) < lanes_used;
    end
  end

  assign o_push  = p2_valid_r && p2_end_r && !i_flush;
  assign o_final = p2_valid_r && p2_final_r;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pr_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      ram_ce_r   <= '0;
    end else begin
      pr_valid_r <= i_rd_valid;
      p2_valid_r <= pr_valid_r;
      ram_ce_r   <= ram_ce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_adv_r   <= '0;
      pr_lane_r  <= '0;
      pr_ram_r   <= '0;
      pr_zero_r  <= 1'b0;
      pr_end_r   <= 1'b0;
      pr_final_r <= 1'b0;
      p2_adv_r   <= '0;
      p2_lane_r  <= '0;
      p2_ram_r   <= '0;
      p2_zero_r  <= 1'b0;
      p2_end_r   <= 1'b0;
      p2_final_r <= 1'b0;
      ob_r       <= '0;
    end else begin
      if (i_start) begin
        ob_r <= '0;
      end

      pr_adv_r   <= i_rd_adv;
      pr_lane_r  <= i_rd_lane;
      pr_ram_r   <= i_rd_ram;
      pr_zero_r  <= i_rd_zero;
      pr_end_r   <= i_rd_end;
      pr_final_r <= i_rd_final;

      p2_adv_r   <= pr_adv_r;
      p2_lane_r  <= pr_lane_r;
      p2_ram_r   <= pr_ram_r;
      p2_zero_r  <= pr_zero_r;
      p2_end_r   <= pr_end_r;
      p2_final_r <= pr_final_r;

      if (p2_valid_r) begin
        ob_r <= p2_end_r ? '0 : ob_merged;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The lanes of a run fall in distinct RAMs
  for (genvar b = 0; b < NUM_RAM; b++) begin : g_assert_ram
    a_one_lane_per_ram :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) ram_hits[b] <= RUN_W'(1));
  end

endmodule
