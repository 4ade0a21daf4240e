// =============================================================================
// ak_dfe_pkg.sv : front end internal types and register map
// =============================================================================

package ak_dfe_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Capture channel
  // ===========================================================================

  localparam int unsigned IDX_W = 16;
  localparam int unsigned FILL_W = WORD_AW + 1;
  localparam int unsigned AGE_W = FILL_W + 1;
  localparam int unsigned PRE_W = WORD_AW;
  localparam int unsigned DROP_W = 32;
  localparam int unsigned RING = BANK_WORDS;
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  typedef enum logic [2:0] {
    CH_DISABLED  = 3'd0,
    CH_ARMING    = 3'd1,
    CH_ARMED     = 3'd2,
    CH_HANDING   = 3'd3,
    CH_TRIGGERED = 3'd4
  } chan_state_e;

  // Channel settings from the registers
  typedef struct packed {
    logic                             enable;
    logic [NUM_SPORT-1:0]             ports;
    logic [GROUP_W-1:0]               group;
    logic [NUM_SPORT-1:0][BANK_W-1:0] banks;
    logic [PRE_W-1:0]                 pre;
    logic [FILL_W-1:0]                wmark;
  } chan_cfg_t;

  // A channel takes samples in these states, and only then holds its ports
  function automatic logic chan_live(chan_state_e state);
    return (state == CH_ARMED) || (state == CH_HANDING) || (state == CH_TRIGGERED);
  endfunction

  // Channel status toward the registers
  typedef struct packed {
    chan_state_e       state;
    logic              held;
    logic              abort_wait;
    logic              ovf;
    logic              relerr;
    logic              skew;
    logic [IDX_W-1:0]  wr;
    logic [IDX_W-1:0]  base;
    logic [IDX_W-1:0]  trig;
    logic [FILL_W-1:0] fill;
    logic [DROP_W-1:0] drop;
    logic              from_wait;
  } chan_stat_t;

  // ===========================================================================
  // Detector and AGC
  // ===========================================================================

  localparam int unsigned DET_LEN = 32;
  localparam int unsigned DET_LEN_W = $clog2(DET_LEN);
  localparam int unsigned POW_W = 2 * ADC_W + 1 + DET_LEN_W;
  // P and NF reach 2^28 at most, one bit under the power sums
  localparam int unsigned LEVEL_W = POW_W - 1;
  localparam int unsigned DWELL_W = 8;
  localparam int unsigned SETTLE_W = 16;
  localparam int unsigned FIRES_W = 16;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned GAIN_MAX = (1 << GAIN_W) - 1;

  typedef enum logic [1:0] {
    DET_SEARCH = 2'd0,
    DET_DWELL  = 2'd1,
    DET_LATCH  = 2'd2
  } det_state_e;

  // Detector settings, a zero delay or window field meaning DET_LEN
  typedef struct packed {
    logic                 enable;
    logic [2:0]           port;
    logic [DET_LEN_W-1:0] delay;
    logic [DET_LEN_W-1:0] window;
    logic [SHIFT_W-1:0]   nf_shift;
    logic [7:0]           th_hi;
    logic [7:0]           th_lo;
    logic [7:0]           gate;
    logic [DWELL_W-1:0]   dwell;
  } det_cfg_t;

  typedef struct packed {
    logic                enable;
    logic [NUM_GAIN-1:0] map;
    logic [GAIN_W-1:0]   step;
    logic [SETTLE_W-1:0] settle;
    logic [LEVEL_W-1:0]  hi;
    logic [LEVEL_W-1:0]  lo;
  } agc_cfg_t;

  // ===========================================================================
  // Register map, offsets within the 0x900 block
  // ===========================================================================

  localparam logic [11:0] DFE_BLOCK = 12'h900;
  localparam int unsigned CHAN_STRIDE_B = 6;

  localparam logic [5:0] R_CAP_CTRL = 6'h00;
  localparam logic [5:0] R_CAP_CFG = 6'h04;
  localparam logic [5:0] R_CAP_BANKS = 6'h08;
  localparam logic [5:0] R_CAP_PRE = 6'h0C;
  localparam logic [5:0] R_CAP_WMARK = 6'h10;
  localparam logic [5:0] R_CAP_TRIG = 6'h14;
  localparam logic [5:0] R_CAP_REL = 6'h18;
  localparam logic [5:0] R_CAP_WRIDX = 6'h1C;
  localparam logic [5:0] R_CAP_TRIGIDX = 6'h20;
  localparam logic [5:0] R_CAP_FILL = 6'h24;
  localparam logic [5:0] R_CAP_DROP = 6'h28;
  localparam logic [5:0] R_CAP_STAT = 6'h2C;
  localparam logic [5:0] R_DET_CFG = 6'h30;
  localparam logic [5:0] R_DET_THR = 6'h34;
  localparam logic [5:0] R_DET_NF = 6'h38;
  localparam logic [5:0] R_DET_STAT = 6'h3C;

  localparam logic [7:0] R_GAIN = 8'h80;
  localparam logic [2:0] R_AGC_BLOCK = 3'b101;
  localparam logic [1:0] R_AGC_CFG = 2'd0;
  localparam logic [1:0] R_AGC_HI = 2'd1;
  localparam logic [1:0] R_AGC_LO = 2'd2;

  // CAP_CFG fields
  localparam int unsigned CFG_GROUP_LSB = 8;

  // CAP_TRIG fields
  localparam int unsigned TRIG_SW = 0;
  localparam int unsigned TRIG_FROM = 1;
  localparam int unsigned TRIG_INDEX_LSB = 16;

  // CAP_STAT fields
  localparam int unsigned STAT_HELD = 4;
  localparam int unsigned STAT_ABORT = 5;
  localparam int unsigned STAT_FROM = 6;
  localparam int unsigned STAT_OVF = 8;
  localparam int unsigned STAT_RELERR = 9;
  localparam int unsigned STAT_SKEW = 10;

endpackage
