// =============================================================================
// ak_vit_pkg.sv : Viterbi decoder widths, fields and layouts
// =============================================================================

package ak_vit_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Ports and code
  // ===========================================================================

  localparam int unsigned NUM_VPORT = 2;
  localparam int unsigned VPORT_IN = 0;
  localparam int unsigned VPORT_OUT = 1;

  localparam int unsigned NUM_STATE = 64;
  localparam int unsigned STATE_W = 6;
  localparam int unsigned GEN_W = 7;
  localparam int unsigned SOFT_W = 6;
  localparam int unsigned BM_W = 8;
  localparam int unsigned PM_W = 12;
  localparam int unsigned PM_FLAT_W = NUM_STATE * PM_W;

  // Start penalty of states other than 0 (-1024 modulo 4096), and the metric
  // spread that the unit asserts
  localparam logic [PM_W-1:0] PM_PENALTY = 12'd3072;
  localparam int unsigned SPREAD_MAX = 1664;

  // Largest metric spread a restore takes, and the cycles its check needs
  localparam int unsigned RESTORE_SPREAD = 768;
  localparam int unsigned SPREAD_LAT = 4;

  // Shortest first job that saves its state
  localparam int unsigned MIN_SAVE_LEN = 6;

  // ===========================================================================
  // Soft input window and pattern
  // ===========================================================================

  localparam int unsigned BEAT_VALUES = 16;
  localparam int unsigned WIN_VALUES = 32;
  localparam int unsigned WIN_AW = 5;
  localparam int unsigned PAT_LEN = 8;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned VALUES_W = 13;

  // ===========================================================================
  // Survivor memory and traceback
  // ===========================================================================

  localparam int unsigned SEG_STEPS = 8;
  localparam int unsigned MERGE_WORDS = 11;
  localparam int unsigned PASS_WORDS = 2;
  localparam int unsigned PASS_STEPS = PASS_WORDS * SEG_STEPS;
  localparam int unsigned PASS_READS = MERGE_WORDS + PASS_WORDS;
  localparam int unsigned POS_W = 4;
  localparam int unsigned SURV_DEPTH = 32;
  localparam int unsigned SURV_AW = 5;
  localparam int unsigned SURV_W = SEG_STEPS * NUM_STATE;
  localparam int unsigned REL_W = 13;
  localparam int unsigned RELW_W = REL_W - 3;
  localparam int unsigned OUT_RING = 256;
  localparam int unsigned BEAT_W = NUM_LANE * CWORD_W;

  // Survivor RAMs: 64 bits wide, and 128 rows deep because that is the
  // smallest macro, so only the lower SURV_DEPTH rows are used
  localparam int unsigned SURV_SPLIT = 8;
  localparam int unsigned SURV_RAM_DEPTH = 128;
  localparam int unsigned SURV_RAM_AW = 7;

  // Ring guard: words the decoder may run ahead of the oldest undecoded word
  localparam int unsigned RING_AHEAD = 30;

  // ===========================================================================
  // Job parameters
  // ===========================================================================

  localparam logic [OP_W-1:0] VIT_OP_DECODE = 7'h01;

  localparam int unsigned LEN_W = 12;
  localparam int unsigned UNDEC_W = 7;
  localparam int unsigned MAX_UNDEC = 103;

  typedef struct packed {
    logic [GEN_W-1:0]   g0;
    logic [GEN_W-1:0]   g1;
    logic               first;
    logic               last;
    logic               cont;
    logic               trunc;
    logic               equal;
    logic [LEN_W-1:0]   len;
    logic [WORD_AW-1:0] state_off;
    logic [PAT_LEN-1:0] keep0;
    logic [PAT_LEN-1:0] keep1;
    logic [PHASE_W-1:0] period_m1;
  } vit_cfg_t;

  // Parameter word 3 is reserved
  function automatic vit_cfg_t vit_cfg(input logic [2:0][XLEN-1:0] param);
    vit_cfg_t cfg;
    cfg.g0        = param[0][6:0];
    cfg.g1        = param[0][14:8];
    cfg.first     = param[0][16];
    cfg.last      = param[0][17];
    cfg.cont      = param[0][18];
    cfg.trunc     = param[0][19];
    cfg.equal     = param[0][20];
    cfg.len       = param[1][11:0];
    cfg.state_off = param[1][25:16];
    cfg.keep0     = param[2][7:0];
    cfg.keep1     = param[2][15:8];
    cfg.period_m1 = param[2][18:16];
    return cfg;
  endfunction

  // ===========================================================================
  // State area
  // ===========================================================================

  localparam int unsigned STATE_WORDS = 236;
  localparam int unsigned STATE_BEATS = 59;
  localparam int unsigned SB_HEADER = 0;
  localparam int unsigned SB_PART = 1;
  localparam int unsigned SB_PM = 5;
  localparam int unsigned SB_SLOTS = 11;
  localparam int unsigned SBEAT_W = 6;
  localparam logic [15:0] STATE_MARKER = 16'h7E11;

  // ===========================================================================
  // Output counts
  // ===========================================================================

  // Bytes of a word below a count of bytes
  function automatic logic [CWORD_W-1:0] low_bytes(input logic [CWORD_W-1:0] word,
                                                   input logic [1:0] bytes);
    logic [CWORD_W-1:0] kept;
    for (int b = 0; b < 4; b++) begin
      kept[8*b+:8] = (2'(b) < bytes) ? word[8*b+:8] : 8'd0;
    end
    return kept;
  endfunction

  function automatic logic [WORD_AW:0] full_count(input logic [COUNT_W-1:0] count);
    return (count == '0) ? (WORD_AW + 1)'(BANK_WORDS) : count;
  endfunction

  // Output words of a job from its carried and decided bit counts: a job that
  // is not last keeps its partial word for the next one
  function automatic logic [COUNT_W-1:0] out_count(input logic [REL_W-1:0] bits,
                                                   input logic [1:0] carried, input logic last);
    logic [REL_W-1:0] total;
    total = bits + REL_W'({carried, 3'd0}) + (last ? REL_W'(31) : '0);
    return COUNT_W'(total >> 5);
  endfunction

  // Output bits of a job that ends at relative step e, whole passes only
  function automatic logic [REL_W-1:0] out_bits(input logic [REL_W-1:0] e, input logic last);
    logic [RELW_W-1:0] words;
    logic [RELW_W-2:0] passes;
    words  = e[REL_W-1:3];
    passes = (RELW_W - 1)'((words - RELW_W'(MERGE_WORDS)) >> 1);
    if (last) begin
      return e;
    end else if (words > RELW_W'(MERGE_WORDS)) begin
      return {passes, 4'd0};
    end
    return '0;
  endfunction

endpackage
