// =============================================================================
// ak_calu_pkg.sv : complex ALU cluster internal types
// =============================================================================

package ak_calu_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Operations
  // ===========================================================================

  localparam logic [OP_W-1:0] CALU_OP_ADD = 7'h01;
  localparam logic [OP_W-1:0] CALU_OP_SUB = 7'h02;
  localparam logic [OP_W-1:0] CALU_OP_COPY = 7'h03;
  localparam logic [OP_W-1:0] CALU_OP_MAG2 = 7'h04;
  localparam logic [OP_W-1:0] CALU_OP_MAX = 7'h05;
  localparam logic [OP_W-1:0] CALU_OP_ROT = 7'h06;
  localparam logic [OP_W-1:0] CALU_OP_CORDIC = 7'h07;
  localparam logic [OP_W-1:0] CALU_OP_DEMAP = 7'h08;

  // Datapath selected by a job
  typedef enum logic [2:0] {
    PATH_ALU    = 3'd0,
    PATH_MAG    = 3'd1,
    PATH_MAX    = 3'd2,
    PATH_ROT    = 3'd3,
    PATH_CORDIC = 3'd4,
    PATH_DEMAP  = 3'd5
  } path_e;

  // ===========================================================================
  // Ports and sizes
  // ===========================================================================

  localparam int unsigned NUM_APORT = 3;
  localparam int unsigned APORT_A = 0;
  localparam int unsigned APORT_B = 1;
  localparam int unsigned APORT_D = 2;

  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned OQ_DEPTH = 32;
  localparam int unsigned OQ_WORDS = OQ_DEPTH * NUM_LANE;
  localparam int unsigned RES_W = $clog2(2 * OQ_WORDS);
  localparam int unsigned SATCNT_W = 16;

  // Demapper: up to eight LLRs per symbol, 6-bit values held in bytes
  localparam int unsigned MOD_W = 3;
  localparam int unsigned MAX_BITS = 8;
  localparam int unsigned LLR_W = 6;
  localparam int signed LLR_MAX = 31;
  localparam int unsigned BEAT_BYTES = NUM_LANE * MAX_BITS;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4;
  localparam int unsigned PACK_WORDS = 12;

  // CORDIC: 16 iterations on 26-bit x and y, angle in units of pi / 2^21
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned CORDIC_W = 26;
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned CORDIC_GUARD = 8;
  localparam int unsigned ANGLE_FRAC = 21;
  localparam logic [15:0] CORDIC_KINV = 16'd19898;

  // ===========================================================================
  // Data types
  // ===========================================================================

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cword_t;

  typedef cword_t [NUM_LANE-1:0] cbeat_t;

  // Job configuration held for the datapath while a job runs
  typedef struct packed {
    path_e              path;
    logic               sub;
    logic               copy;
    logic               key_real;
    logic [MOD_W-1:0]   modulation;
    logic               weight;
    logic [SHIFT_W-1:0] shift;
    logic [15:0]        spacing;
    logic [15:0]        scale;
    logic [PHASE_W-1:0] freq;
    logic [PHASE_W-1:0] phase;
  } calu_cfg_t;

  // Output queue entry
  typedef struct packed {
    logic [NUM_LANE-1:0]              mask;
    logic [NUM_LANE-1:0][CWORD_W-1:0] data;
  } oq_entry_t;

  // Bits per symbol and per axis of each modulation
  function automatic logic [3:0] bits_per_symbol(input logic [MOD_W-1:0] modulation);
    case (modulation)
      3'd0:    return 4'd1;
      3'd1:    return 4'd2;
      3'd2:    return 4'd4;
      3'd3:    return 4'd6;
      default: return 4'd8;
    endcase
  endfunction

  // Products are taken as four 8 x 8 byte products. The next stage sums
  // the two cross products, and the one after adds them, shifted by a byte,
  // to the high and low products set side by side. Operands are 17 bits, so
  // that 16-bit unsigned values fit, and products 34 bits.
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WIDE_W = SAMPLE_W + 1;
  localparam int unsigned BYTE_PROD_W = 2 * (WIDE_W - BYTE_W);
  localparam int unsigned WIDE_PROD_W = 2 * WIDE_W;

  typedef struct packed {
    logic signed [BYTE_PROD_W-1:0] high;
    logic signed [BYTE_PROD_W-1:0] cross_a;
    logic signed [BYTE_PROD_W-1:0] cross_b;
    logic [2*BYTE_W-1:0]           low;
  } part_t;

  typedef struct packed {
    logic [WIDE_PROD_W-1:0]      outer;
    logic signed [BYTE_PROD_W:0] middle;
  } middle_t;

  function automatic part_t split_product(input logic signed [WIDE_W-1:0] a,
                                          input logic signed [WIDE_W-1:0] b);
    part_t part;
    part.high    = $signed(a[WIDE_W-1:BYTE_W]) * $signed(b[WIDE_W-1:BYTE_W]);
    part.cross_a = $signed(a[WIDE_W-1:BYTE_W]) * $signed({1'b0, b[BYTE_W-1:0]});
    part.cross_b = $signed({1'b0, a[BYTE_W-1:0]}) * $signed(b[WIDE_W-1:BYTE_W]);
    part.low     = a[BYTE_W-1:0] * b[BYTE_W-1:0];
    return part;
  endfunction

  function automatic middle_t sum_cross(input part_t part);
    middle_t sum;
    sum.outer  = {part.high, part.low};
    sum.middle = (BYTE_PROD_W + 1)'(part.cross_a) + (BYTE_PROD_W + 1)'(part.cross_b);
    return sum;
  endfunction

  function automatic logic signed [WIDE_PROD_W-1:0] join_product(input middle_t sum);
    return sum.outer + (WIDE_PROD_W'(sum.middle) <<< BYTE_W);
  endfunction

  // A square needs one cross product, doubled, so it takes two stages
  typedef struct packed {
    logic signed [2*BYTE_W-1:0] high;
    logic signed [2*BYTE_W-1:0] middle;
    logic [2*BYTE_W-1:0]        low;
  } square_t;

  function automatic square_t split_square(input logic signed [SAMPLE_W-1:0] a);
    square_t part;
    part.high   = $signed(a[SAMPLE_W-1:BYTE_W]) * $signed(a[SAMPLE_W-1:BYTE_W]);
    part.middle = $signed(a[SAMPLE_W-1:BYTE_W]) * $signed({1'b0, a[BYTE_W-1:0]});
    part.low    = a[BYTE_W-1:0] * a[BYTE_W-1:0];
    return part;
  endfunction

  function automatic logic signed [2*SAMPLE_W-1:0] join_square(input square_t part);
    return {part.high, part.low} + ((2 * SAMPLE_W)'(part.middle) <<< (BYTE_W + 1));
  endfunction

endpackage
