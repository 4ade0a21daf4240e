// =============================================================================
// ak_bit_deint_pkg.sv : deinterleaver widths, layouts and run limits
// =============================================================================

package ak_bit_deint_pkg;

  import ak_bit_pkg::*;

  localparam int unsigned LANE_W = 4;
  localparam int unsigned RUN_W = 5;
  localparam int unsigned POS_W = 12;
  localparam int unsigned OFF_W = 8;

  // Buffer layouts. SKEW needs columns and rows of at least SHORT LLRs. With
  // shorter columns the block is kept in input order, with shorter rows in
  // output order, and the other phase then strides by at most SHORT - 1.
  typedef enum logic [1:0] {
    LAYOUT_SKEW   = 2'd0,
    LAYOUT_INPUT  = 2'd1,
    LAYOUT_OUTPUT = 2'd2
  } layout_e;

  localparam int unsigned SHORT = 8;

  // A stride of 4 LLRs meets only four RAMs in plain order, so for it the
  // buffer rotates each 16-LLR row by its address (RAM (p + p div 16) mod 16
  // for buffer position p), which keeps runs of 15 lanes in distinct RAMs.
  localparam int unsigned DIAG_STRIDE = 4;
  localparam int unsigned DIAG_RUN = 15;

  // Job shape, loaded at the start of a deinterleave
  typedef struct packed {
    logic              table_mode;
    logic [1:0]        esize_log;
    logic [POS_W-1:0]  col_len;
    logic [POS_W-1:0]  row_len;
    logic [POS_W-1:0]  cols;
    logic [LANE_W-1:0] esize_rot;
    layout_e           layout;
    logic              diag;
    logic [2:0]        stride;
    logic [2:0]        rd_shift;
    logic [2:0]        esize_mask;
  } shape_t;

  // Offset of lane m of a strided run from its first lane, for an element
  // offset e0 element its group of E and a stride S of at most SHORT - 1
  function automatic logic [OFF_W-1:0] lane_offset(input logic [2:0] e0, input logic [4:0] m,
                                                   input logic [1:0] esize_log,
                                                   input logic [2:0] stride);
    logic [4:0] t;
    logic [4:0] groups;
    logic [4:0] element;
    t       = 5'(e0) + m;
    groups  = t >> esize_log;
    element = t & ((5'd1 << esize_log) - 5'd1);
    return OFF_W'(groups) * OFF_W'(stride) + OFF_W'(element) - OFF_W'(e0);
  endfunction

  // Lanes of a strided run, from its first, whose offsets fall in distinct
  // RAMs. This depends only on e0 and the job's shape.
  function automatic logic [RUN_W-1:0] run_limit(input logic [2:0] e0, input logic [1:0] esize_log,
                                                 input logic [2:0] stride);
    logic [    RUN_W-1:0]             limit;
    logic                             clash;
    logic [BEAT_LLRS-1:0][LANE_W-1:0] ram;
    limit = RUN_W'(BEAT_LLRS);
    clash = 1'b0;
    for (int m = 0; m < BEAT_LLRS; m++) begin
      ram[m] = LANE_W'(lane_offset(e0, 5'(m), esize_log, stride));
    end
    for (int m = 1; m < BEAT_LLRS; m++) begin
      for (int n = 0; n < m; n++) begin
        if (!clash && ram[m] == ram[n]) begin
          clash = 1'b1;
          limit = RUN_W'(m);
        end
      end
    end
    return limit;
  endfunction

  // Every limit as a constant table indexed by {esize_log, stride, e0}
  localparam int unsigned LIMIT_KEYS = 256;

  function automatic logic [LIMIT_KEYS-1:0][RUN_W-1:0] limit_table();
    logic [LIMIT_KEYS-1:0][RUN_W-1:0] table_out;
    for (int k = 0; k < LIMIT_KEYS; k++) begin
      table_out[k] = run_limit(3'(k), 2'(k >> 6), 3'(k >> 3));
    end
    return table_out;
  endfunction

  localparam logic [LIMIT_KEYS-1:0][RUN_W-1:0] LIMITS = limit_table();

endpackage
