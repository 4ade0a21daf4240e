// =============================================================================
// ak_bit_pkg.sv : bit accelerator internal types
// =============================================================================

package ak_bit_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Operations
  // ===========================================================================

  localparam logic [OP_W-1:0] BIT_OP_DEINT_RC = 7'h01;
  localparam logic [OP_W-1:0] BIT_OP_DEINT_TAB = 7'h02;
  localparam logic [OP_W-1:0] BIT_OP_DESCRAMBLE = 7'h03;
  localparam logic [OP_W-1:0] BIT_OP_CRC = 7'h04;
  localparam logic [OP_W-1:0] BIT_OP_PACK = 7'h05;
  localparam logic [OP_W-1:0] BIT_OP_UNPACK = 7'h06;

  // ===========================================================================
  // Ports
  // ===========================================================================

  localparam int unsigned NUM_BPORT = 3;
  localparam int unsigned BPORT_IN = 0;
  localparam int unsigned BPORT_OUT = 1;
  localparam int unsigned BPORT_TAB = 2;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LLR_W = 6;
  localparam int unsigned BEAT_LLRS = 16;
  localparam int unsigned NUM_RAM = 16;
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_AW = 7;
  localparam int unsigned MAX_LLR = 2048;
  localparam int unsigned LLR_CNT_W = 12;
  localparam int unsigned WCNT_W = 11;
  localparam int unsigned OQ_DEPTH = 8;
  localparam int unsigned OQ_AW = 3;

  // Kill acknowledge bound in cycles from the first kill cycle
  localparam int unsigned BIT_ACK_MAX = 2;

  // Checks, one bit each in result word 0 of a refused job
  localparam int unsigned CHK_OP = 0;
  localparam int unsigned CHK_DESC = 1;
  localparam int unsigned CHK_DIR = 2;
  localparam int unsigned CHK_COUNT = 3;
  localparam int unsigned CHK_PARAM = 4;
  localparam int unsigned NUM_CHK = 5;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [NUM_LANE-1:0][CWORD_W-1:0] wbeat_t;

  // Output beat toward the OUT port
  typedef struct packed {
    logic [NUM_LANE-1:0] mask;
    wbeat_t              data;
  } obeat_t;

  // Word counts of one job, derived at its start
  typedef struct packed {
    logic [LLR_CNT_W-1:0] llrs;
    logic [WCNT_W-1:0] in_words;
    logic [WCNT_W-1:0] out_words;
    logic [WCNT_W-1:0] tab_words;
  } counts_t;

  function automatic logic [LLR_W-1:0] llr_of(input wbeat_t beat,
                                              input logic [$clog2(4*NUM_LANE)-1:0] lane);
    return beat[lane/4][8*(lane%4)+:LLR_W];
  endfunction

  function automatic logic [7:0] llr_byte(input logic [LLR_W-1:0] llr);
    return {{(8 - LLR_W) {llr[LLR_W-1]}}, llr};
  endfunction

  function automatic logic [31:0] reverse32(input logic [31:0] value);
    logic [31:0] result;
    for (int b = 0; b < 32; b++) begin
      result[b] = value[31-b];
    end
    return result;
  endfunction

endpackage
