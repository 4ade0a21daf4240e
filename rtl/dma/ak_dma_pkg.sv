// =============================================================================
// ak_dma_pkg.sv : AXI4 DMA internal types and sizes
// =============================================================================

package ak_dma_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Operations
  // ===========================================================================

  localparam logic [OP_W-1:0] DMA_OP_MOVE = 7'h00;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = 16;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;

  localparam int unsigned NUM_DPORT = 2;
  localparam int unsigned DPORT_TO = 0;
  localparam int unsigned DPORT_FROM = 1;

  localparam int unsigned SADDR_W = 28;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned MAX_LEN = 16;
  localparam int unsigned PAGE_BEATS = 256;
  localparam int unsigned BURST_CNT_W = 4;
  localparam int unsigned MAX_BURSTS = 8;
  localparam int unsigned LIVE_RD_W = 8;
  localparam int unsigned OWED_RD_W = 8;
  localparam int unsigned OWED_RD_MAX = 128;
  localparam int unsigned OWED_WR_W = 4;
  localparam int unsigned OWED_WR_MAX = 8;
  localparam int unsigned RBUF_DEPTH = 4;
  localparam int unsigned WBUF_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 8;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;

  // ===========================================================================
  // Descriptor as held in a context queue
  // ===========================================================================

  typedef struct packed {
    logic                refused;
    logic [GROUP_W-1:0]  group;
    logic [EPOCH_W-1:0]  epoch;
    logic [SLOT_W-1:0]   slot;
    logic                armed;
    logic [TIME_W-1:0]   deadline;
    logic                fast;
    logic                has_bank;
    sdesc_t              desc;
    logic [TICKET_W-1:0] ticket;
    logic [SADDR_W-1:0]  addr;
    logic [BEAT_W-1:0]   beats;
    logic [COUNT_W-1:0]  words;
    logic [NUM_LANE-1:0] last_mask;
  } dma_desc_t;

  // Head of a context queue
  typedef enum logic [2:0] {
    HS_EMPTY = 3'd0,
    HS_WAIT = 3'd1,
    HS_RUN = 3'd2,
    HS_DROP = 3'd3,
    HS_RESP = 3'd4,
    HS_CPL = 3'd5,
    HS_KDROP = 3'd6,
    HS_SETTLE = 3'd7
  } head_e;

  // Cycles from a load grant until the port shows the new bank
  localparam int unsigned SETTLE_CYCLES = 3;

  // One burst loaded into the AR or AW register
  typedef struct packed {
    logic               valid;
    logic [CTX_W-1:0]   id;
    logic [SADDR_W-1:0] addr;
    logic [LEN_W-1:0]   len;
  } burst_t;

  // Read beat or write response taken on AXI, as told to its context
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] id;
    logic             owed;
    logic             last;
    logic             err;
  } rsp_t;

endpackage
