// =============================================================================
// ak_mem_pkg.sv : data memory internal types and functions
// =============================================================================

package ak_mem_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Kill acknowledge at most this many cycles after the first kill cycle
  localparam int unsigned MEM_ACK_MAX = 20;

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_AW = 3;
  localparam int unsigned FIFO_CW = 4;
  localparam int unsigned ELEM_W = 12;
  localparam int unsigned GROUP_CW = 10;
  localparam int unsigned ACC_W = 14;
  localparam int unsigned OFF_W = 18;
  localparam int unsigned IDX_W = 16;

  // ===========================================================================
  // Beat held in a bank FIFO or a port register
  // ===========================================================================

  typedef struct packed {
    logic [NUM_LANE-1:0]              mask;
    logic                             last;
    logic [NUM_LANE-1:0][CWORD_W-1:0] data;
  } beat_t;

  // ===========================================================================
  // One issued stream access, as the generator offers it
  // ===========================================================================

  typedef struct packed {
    logic                             valid;
    logic                             table_rd;
    logic                             dir;
    logic [NUM_LANE-1:0]              lanes;
    logic [NUM_LANE-1:0][WORD_AW-1:0] addr;
    logic [NUM_LANE-1:0][1:0]         sub;
    logic [NUM_LANE-1:0][1:0]         elane;
    logic [NUM_LANE-1:0]              off;
    logic                             adv;
    logic                             final_acc;
    logic                             flush_b;
    logic                             need_b;
  } acc_t;

  // Tag of one sub-bank access, carried beside the RAM
  typedef enum logic [1:0] {
    SRC_NONE   = 2'd0,
    SRC_STREAM = 2'd1,
    SRC_TABLE  = 2'd2,
    SRC_SCALAR = 2'd3
  } src_e;

  typedef struct packed {
    src_e       src;
    logic [1:0] elane;
    logic       off;
  } sub_tag_t;

  // Per-access flags that travel with the read data
  typedef struct packed {
    logic valid;
    logic adv;
    logic final_acc;
    logic flush_b;
  } acc_flag_t;

  // Side-path access to one bank
  typedef struct packed {
    logic               valid;
    logic               write;
    logic [1:0]         sub;
    logic [SUB_AW-1:0]  row;
    logic [CWORD_W-1:0] data;
  } side_t;

  // Bank load command from the connection control. A load from a port
  // (queued) restarts the bank pipeline, a fast start finds it idle.
  typedef struct packed {
    logic   load;
    logic   queued;
    logic   flush;
    sdesc_t desc;
  } bank_cmd_t;

  // ===========================================================================
  // Ticket entry
  // ===========================================================================

  typedef enum logic [1:0] {
    TK_JOB     = 2'd0,
    TK_CLAIM   = 2'd1,
    TK_GIVE    = 2'd2,
    TK_RELEASE = 2'd3
  } tk_kind_e;

  typedef struct packed {
    tk_kind_e           kind;
    logic [GROUP_W-1:0] group;
    logic [GROUP_W-1:0] target;
    logic               has_port;
    logic [PORT_W-1:0]  port;
    logic               void_tk;
    logic               to_home;
    logic               started;
  } ticket_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Skewed sub-bank, base-4 digit sum mod 4
  function automatic logic [1:0] sub_of(input logic [WORD_AW-1:0] a);
    return a[1:0] + a[3:2] + a[5:4] + a[7:6] + a[9:8];
  endfunction

  function automatic logic [9:0] rev10(input logic [9:0] x);
    logic [9:0] r;
    for (int i = 0; i < 10; i++) r[i] = x[9-i];
    return r;
  endfunction

  function automatic logic [9:0] drev5(input logic [9:0] x);
    logic [9:0] r;
    for (int i = 0; i < 5; i++) r[2*i+:2] = x[2*(4-i)+:2];
    return r;
  endfunction

  // Stream port of a job's descriptor slot
  function automatic logic [PORT_W:0] port_of(input unit_e unit, input int unsigned slot,
                                              input logic dir);
    logic              ok;
    logic [PORT_W-1:0] p;
    ok = unit_slots(unit) [slot[1:0]];
    p  = '0;
    case (unit)
      UNIT_CMAC0: begin
        p = PORT_W'(PORT_CMAC0_A + slot);
      end
      UNIT_CMAC1: begin
        p = PORT_W'(PORT_CMAC1_A + slot);
      end
      UNIT_CALU: begin
        p = PORT_W'(PORT_CALU_A + slot);
      end
      UNIT_VIT: begin
        p = PORT_W'(PORT_VIT_IN + slot);
      end
      UNIT_BIT: begin
        p = PORT_W'(PORT_BIT_IN + slot);
      end
      UNIT_DMA: begin
        p = (dir == DIR_WRITE) ? PORT_DMA_TO : PORT_DMA_FROM;
      end
      default: ;
    endcase
    return {ok, p};
  endfunction

  function automatic logic owner_eq(input owner_t a, input owner_t b);
    return (a.kind == b.kind) && ((a.kind == OWN_FREE) || (a.id == b.id));
  endfunction

  function automatic owner_t group_owner(input logic [GROUP_W-1:0] g);
    owner_t o;
    o.kind = OWN_GROUP;
    o.id   = g;
    return o;
  endfunction

endpackage
