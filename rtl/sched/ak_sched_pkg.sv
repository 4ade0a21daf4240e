// =============================================================================
// ak_sched_pkg.sv : scheduler register layout and internal types
// =============================================================================

package ak_sched_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned JOBCNT_W = 4;
  localparam int unsigned RETRY_PERIOD = 16;
  localparam int unsigned NUM_ABORT_SRC = 4;
  localparam logic [XLEN-1:0] SLACK_INIT = 32'h7FFF_FFFF;

  // ===========================================================================
  // Context registers, 0x40 apart from REG_CTX_OFF
  // ===========================================================================

  localparam logic [5:0] CTX_CTRL = 6'h00;
  localparam logic [5:0] CTX_STATUS = 6'h04;
  localparam logic [5:0] CTX_PC = 6'h08;
  localparam logic [5:0] CTX_SP = 6'h0C;
  localparam logic [5:0] CTX_GROUP = 6'h10;
  localparam logic [5:0] CTX_WAKE = 6'h14;
  localparam logic [5:0] CTX_CYCLES = 6'h18;
  localparam logic [5:0] CTX_EVENTS = 6'h1C;
  localparam logic [5:0] CTX_FAULT_CAUSE = 6'h20;
  localparam logic [5:0] CTX_FAULT_PC = 6'h24;
  localparam logic [5:0] CTX_FAULT_VALUE = 6'h28;
  localparam logic [5:0] CTX_JOBS = 6'h2C;

  // CTX_CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_HALT = 1;
  localparam int unsigned CTRL_RESUME = 2;
  localparam int unsigned CTRL_STEP = 3;

  // ===========================================================================
  // Group registers, 0x20 apart from REG_GROUP_OFF
  // ===========================================================================

  localparam logic [4:0] GRP_DEADLINE = 5'h00;
  localparam logic [4:0] GRP_SCHED = 5'h04;
  localparam logic [4:0] GRP_ABS = 5'h08;
  localparam logic [4:0] GRP_STATUS = 5'h0C;
  localparam logic [4:0] GRP_MISSES = 5'h10;
  localparam logic [4:0] GRP_ABORTS = 5'h14;
  localparam logic [4:0] GRP_MIN_SLACK = 5'h18;
  localparam logic [4:0] GRP_CMD = 5'h1C;

  // GRP_CMD bits
  localparam int unsigned CMD_ARM = 0;
  localparam int unsigned CMD_DISARM = 1;
  localparam int unsigned CMD_ABORT = 2;

  // ===========================================================================
  // Timer registers, 0x10 apart from REG_TIMER_OFF
  // ===========================================================================

  localparam logic [3:0] TMR_CTRL = 4'h0;
  localparam logic [3:0] TMR_PERIOD = 4'h4;
  localparam logic [3:0] TMR_COUNT = 4'h8;

  // ===========================================================================
  // Internal register access, one per cycle, answered the next cycle
  // ===========================================================================

  typedef struct packed {
    logic            valid;
    logic            write;
    logic [11:0]     addr;
    logic [XLEN-1:0] wdata;
  } reg_acc_t;

  typedef struct packed {
    logic            hit;
    logic            err;
    logic [XLEN-1:0] rdata;
  } reg_ans_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
  } group_op_t;

  // One step of an abort sequence, applied to a set of groups
  typedef struct packed {
    logic                 valid;
    logic [NUM_GROUP-1:0] groups;
  } group_set_t;

endpackage
