// =============================================================================
// ak_cmac_pkg.sv : complex MAC cluster internal types
// =============================================================================

package ak_cmac_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Operations and parameters
  // ===========================================================================

  localparam logic [OP_W-1:0] CMAC_OP_FFT = 7'h01;
  localparam logic [OP_W-1:0] CMAC_OP_DOT = 7'h02;
  localparam logic [OP_W-1:0] CMAC_OP_CORR = 7'h03;
  localparam logic [OP_W-1:0] CMAC_OP_VMUL = 7'h04;
  localparam logic [OP_W-1:0] CMAC_OP_MATVEC = 7'h05;

  // Kill acknowledge at most this many cycles after the first kill cycle
  localparam int unsigned CMAC_ACK_MAX = 2;

  localparam int unsigned NUM_CPORT = 3;
  localparam int unsigned CPORT_A = 0;
  localparam int unsigned CPORT_B = 1;
  localparam int unsigned CPORT_D = 2;

  // Write port select of a pass that writes nothing
  localparam logic [1:0] WPORT_NONE = 2'd3;

  localparam int unsigned ACC_W = 40;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned CPLX_W = 33;
  localparam int unsigned BFLY_W = 35;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned HEAD_W = 4;
  localparam int unsigned TWI_W = 10;
  localparam int unsigned ALIGN_W = 4;
  localparam int unsigned OQ_DEPTH = 16;
  localparam int unsigned SATCNT_W = 16;

  // VMUL lane-sum field, parameter word 0 bits 7:6
  localparam logic [1:0] CMAC_SUM_NONE = 2'd0;
  localparam logic [1:0] CMAC_SUM_PAIR = 2'd1;
  localparam logic [1:0] CMAC_SUM_QUAD = 2'd2;

  // FFT guard bits and twiddle scale
  localparam int unsigned GUARD_BITS = 3;
  localparam int unsigned TW_FRAC = 14;
  localparam logic signed [SAMPLE_W-1:0] TW_ONE = 16'sd16384;

  // ===========================================================================
  // Data types
  // ===========================================================================

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cword_t;

  typedef cword_t [NUM_LANE-1:0] cbeat_t;

  // Pass kinds
  typedef enum logic [2:0] {
    PK_SCAN  = 3'd0,
    PK_FFT   = 3'd1,
    PK_DOT   = 3'd2,
    PK_VMUL  = 3'd3,
    PK_CORR  = 3'd4,
    PK_MLOAD = 3'd5,
    PK_MAT   = 3'd6,
    PK_VSUM  = 3'd7
  } pass_e;

  // Per-pass datapath configuration, constant while a pass runs
  typedef struct packed {
    pass_e                            kind;
    logic                             inverse;
    logic                             conj;
    logic [SHIFT_W-1:0]               shift;
    logic [2:0]                       stage;
    logic [1:0]                       rows;
    logic [1:0]                       cols;
    logic                             quad;
    logic [NUM_LANE-1:0][ALIGN_W-1:0] align;
  } pass_cfg_t;

  // Control of one beat down the pipeline
  typedef struct packed {
    logic                valid;
    logic [NUM_LANE-1:0] mask;
    logic                clear;
    logic                emit;
    logic                push;
    logic [1:0]          lane;
    logic                result;
  } beat_t;

  // Output queue entry
  typedef struct packed {
    logic [NUM_LANE-1:0] mask;
    cbeat_t              data;
  } oq_entry_t;

endpackage
