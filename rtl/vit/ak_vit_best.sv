// =============================================================================
// ak_vit_best.sv : pipelined best-state comparator tree
// =============================================================================

module ak_vit_best
  import ak_pkg::*;
  import ak_vit_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_valid,
    input logic [    TAG_W-1:0] i_tag,
    input logic [PM_FLAT_W-1:0] i_pm,

    output logic               o_valid,
    output logic [  TAG_W-1:0] o_tag,
    output logic [STATE_W-1:0] o_state
);

  typedef struct packed {
    logic [PM_W-1:0]    metric;
    logic [STATE_W-1:0] state;
  } cand_t;

  // The upper candidate wins only when strictly larger, so a tie keeps the
  // lower state number.
  function automatic cand_t pick(input cand_t lower, input cand_t upper);
    logic [PM_W-1:0] diff;
    diff = upper.metric - lower.metric;
    return ((diff != '0) && !diff[PM_W-1]) ? upper : lower;
  endfunction

  // ===========================================================================
  // Levels 1 and 2
  // ===========================================================================

  cand_t [NUM_STATE-1:0] leaf;
  cand_t [         15:0] stage1;
  cand_t [         15:0] stage1_r;

  always_comb begin
    for (int s = 0; s < NUM_STATE; s++) begin
      leaf[s].metric = i_pm[PM_W*s+:PM_W];
      leaf[s].state  = STATE_W'(s);
    end
    for (int n = 0; n < 16; n++) begin
      stage1[n] = pick(pick(leaf[4*n], leaf[4*n+1]), pick(leaf[4*n+2], leaf[4*n+3]));
    end
  end

  // ===========================================================================
  // Levels 3 and 4
  // ===========================================================================

  cand_t [3:0] stage2;
  cand_t [3:0] stage2_r;

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      stage2[n] =
          pick(pick(stage1_r[4*n], stage1_r[4*n+1]), pick(stage1_r[4*n+2], stage1_r[4*n+3]));
    end
  end

  // ===========================================================================
  // Levels 5 and 6
  // ===========================================================================

  cand_t stage3;
  cand_t stage3_r;

  assign stage3 = pick(pick(stage2_r[0], stage2_r[1]), pick(stage2_r[2], stage2_r[3]));

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [2:0]            valid_r;
  logic [2:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r    <= {tag_r[1:0], i_tag};
    stage1_r <= stage1;
    stage2_r <= stage2;
    stage3_r <= stage3;
  end

  assign o_valid = valid_r[2];
  assign o_tag   = tag_r[2];
  assign o_state = stage3_r.state;

  logic unused_metric;
  assign unused_metric = ^stage3_r.metric;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

endmodule
