// =============================================================================
// ak_pkg.sv : Angklung-BBP shared types and constants
// =============================================================================

package ak_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NUM_CTX      = 8;
  localparam int unsigned CTX_W        = 3;
  localparam int unsigned NUM_GROUP    = 32;
  localparam int unsigned GROUP_W      = 5;
  localparam int unsigned EPOCH_W      = 4;
  localparam int unsigned TIME_W       = 32;

  localparam int unsigned NUM_BANK     = 16;
  localparam int unsigned BANK_W       = 4;
  localparam int unsigned BANK_WORDS   = 1024;
  localparam int unsigned WORD_AW      = 10;
  localparam int unsigned NUM_LANE     = 4;
  localparam int unsigned NUM_SUB      = 4;
  localparam int unsigned SUB_ROWS     = 256;
  localparam int unsigned SUB_AW       = 8;
  localparam int unsigned SAMPLE_W     = 16;
  localparam int unsigned CWORD_W      = 32;

  localparam int unsigned TICKET_W     = 3;
  localparam int unsigned MAX_TICKETS  = 4;

  localparam int unsigned NUM_UNIT     = 6;
  localparam int unsigned UNIT_W       = 3;
  localparam int unsigned NUM_PORT     = 16;
  localparam int unsigned PORT_W       = 4;
  localparam int unsigned NUM_DESC     = 4;
  localparam int unsigned NUM_PARAM    = 4;
  localparam int unsigned NUM_SLOT     = 4;
  localparam int unsigned SLOT_W       = 2;
  localparam int unsigned OP_W         = 7;
  localparam int unsigned QUEUE_DEPTH  = 2;

  localparam int unsigned NUM_EVENT    = 16;
  localparam int unsigned EV_W         = 4;
  localparam int unsigned NUM_TIMER    = 4;

  localparam int unsigned NUM_SPORT    = 5;
  localparam int unsigned ADC_W        = 12;
  localparam int unsigned NUM_CHAN     = 2;
  localparam int unsigned CHAN_W       = 1;
  localparam int unsigned NUM_GAIN     = 4;
  localparam int unsigned GAIN_W       = 6;

  localparam int unsigned XLEN         = 32;
  localparam int unsigned NUM_LOOP     = 2;

  // ===========================================================================
  // Address map (controller and APB see the same 20-bit map)
  // ===========================================================================

  localparam int unsigned ADDR_W       = 20;
  localparam logic [ADDR_W-1:0] ITCM_BASE = 20'h0_0000;
  localparam int unsigned ITCM_BYTES   = 16384;
  localparam logic [ADDR_W-1:0] DTCM_BASE = 20'h1_0000;
  localparam int unsigned DTCM_BYTES   = 8192;
  localparam logic [ADDR_W-1:0] REG_BASE  = 20'h2_0000;
  localparam int unsigned REG_BYTES    = 65536;
  localparam logic [ADDR_W-1:0] BANK_BASE = 20'h8_0000;
  localparam int unsigned BANK_BYTES   = 4096;

  // ===========================================================================
  // Units and stream ports
  // ===========================================================================

  typedef enum logic [UNIT_W-1:0] {
    UNIT_CMAC0 = 3'd0,
    UNIT_CMAC1 = 3'd1,
    UNIT_CALU  = 3'd2,
    UNIT_VIT   = 3'd3,
    UNIT_BIT   = 3'd4,
    UNIT_DMA   = 3'd5
  } unit_e;

  typedef enum logic [PORT_W-1:0] {
    PORT_CMAC0_A  = 4'd0,
    PORT_CMAC0_B  = 4'd1,
    PORT_CMAC0_D  = 4'd2,
    PORT_CMAC1_A  = 4'd3,
    PORT_CMAC1_B  = 4'd4,
    PORT_CMAC1_D  = 4'd5,
    PORT_CALU_A   = 4'd6,
    PORT_CALU_B   = 4'd7,
    PORT_CALU_D   = 4'd8,
    PORT_VIT_IN   = 4'd9,
    PORT_VIT_OUT  = 4'd10,
    PORT_BIT_IN   = 4'd11,
    PORT_BIT_OUT  = 4'd12,
    PORT_BIT_TAB  = 4'd13,
    PORT_DMA_TO   = 4'd14,
    PORT_DMA_FROM = 4'd15
  } port_e;

  // Descriptor slots for which a unit has a stream port. A job that names
  // another slot is refused at issue.
  function automatic logic [3:0] unit_slots(input unit_e unit);
    case (unit)
      UNIT_CMAC0, UNIT_CMAC1, UNIT_CALU, UNIT_BIT: return 4'b0111;
      UNIT_VIT:                                    return 4'b0011;
      UNIT_DMA:                                    return 4'b0001;
      default:                                     return 4'b0000;
    endcase
  endfunction

  // ===========================================================================
  // Ownership
  // ===========================================================================

  typedef enum logic [1:0] {
    OWN_FREE  = 2'd0,
    OWN_GROUP = 2'd1,
    OWN_CHAN  = 2'd2
  } own_kind_e;

  typedef struct packed {
    own_kind_e          kind;
    logic [GROUP_W-1:0] id;
  } owner_t;

  typedef enum logic [1:0] {
    BOP_CLAIM   = 2'd0,
    BOP_GIVE    = 2'd1,
    BOP_RELEASE = 2'd2
  } bank_op_e;

  // Ownership operation, issued by the controller in EX
  typedef struct packed {
    logic               valid;
    bank_op_e           op;
    logic [BANK_W-1:0]  bank;
    logic [CTX_W-1:0]   ctx;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic [GROUP_W-1:0] target;
  } own_op_t;

  // ===========================================================================
  // Stream descriptor
  // ===========================================================================

  typedef enum logic [2:0] {
    AM_LINEAR   = 3'd0,
    AM_STRIDED  = 3'd1,
    AM_CIRC     = 3'd2,
    AM_INDIRECT = 3'd3,
    AM_BITREV   = 3'd4,
    AM_DIGITREV = 3'd5,
    AM_FFT      = 3'd6
  } amode_e;

  localparam int unsigned STEP_W  = 11;
  localparam int unsigned COUNT_W = 11;

  // Descriptor word 0 : count[31:21] step[20:10] base[9:0]
  // Descriptor word 1 : dir[27] mode[26:24] bank[23:20] hi[19:10] lo[9:0]
  typedef struct packed {
    logic               dir;
    amode_e             mode;
    logic [BANK_W-1:0]  bank;
    logic [WORD_AW-1:0] hi;
    logic [WORD_AW-1:0] lo;
    logic [COUNT_W-1:0] count;
    logic [STEP_W-1:0]  step;
    logic [WORD_AW-1:0] base;
  } sdesc_t;

  localparam logic DIR_READ  = 1'b0;
  localparam logic DIR_WRITE = 1'b1;

  // ===========================================================================
  // Job message
  // ===========================================================================

  typedef struct packed {
    unit_e                              unit;
    logic [OP_W-1:0]                    op;
    logic [CTX_W-1:0]                   ctx;
    logic [GROUP_W-1:0]                 group;
    logic [EPOCH_W-1:0]                 epoch;
    logic [SLOT_W-1:0]                  slot;
    logic                               armed;
    logic [TIME_W-1:0]                  deadline;
    logic                               fast;
    logic [NUM_DESC-1:0]                desc_valid;
    sdesc_t [NUM_DESC-1:0]              desc;
    logic [NUM_DESC-1:0][TICKET_W-1:0]  ticket;
    logic [NUM_PARAM-1:0][XLEN-1:0]     param;
  } job_t;

  // ===========================================================================
  // Completion record
  // ===========================================================================

  // CST_ERROR: the job's configuration was refused at its start
  typedef enum logic [2:0] {
    CST_DONE      = 3'd0,
    CST_ABORTED   = 3'd1,
    CST_BOUNDS    = 3'd2,
    CST_SATURATED = 3'd3,
    CST_ERROR     = 3'd4
  } cpl_status_e;

  typedef struct packed {
    unit_e              unit;
    logic [CTX_W-1:0]   ctx;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic [SLOT_W-1:0]  slot;
    cpl_status_e        status;
    logic [1:0][XLEN-1:0] result;
  } cpl_t;

  // ===========================================================================
  // Stream port (four lanes each way, direction set by the bank's generator)
  // ===========================================================================

  typedef struct packed {
    logic                                rd_ready;
    logic                                wr_valid;
    logic [NUM_LANE-1:0]                 wr_mask;
    logic [NUM_LANE-1:0][CWORD_W-1:0]    wr_data;
  } strm_req_t;

  typedef struct packed {
    logic                                rd_valid;
    logic [NUM_LANE-1:0]                 rd_mask;
    logic [NUM_LANE-1:0][CWORD_W-1:0]    rd_data;
    logic                                rd_last;
    logic                                wr_ready;
    logic                                wr_last;
    logic                                idle;
    logic                                fault;
  } strm_rsp_t;

  // Connection control, one per stream port
  typedef struct packed {
    logic   load;
    logic   drop;
    sdesc_t desc;
  } strm_ctl_t;

  // ===========================================================================
  // Events, kill and abort
  // ===========================================================================

  typedef enum logic [EV_W-1:0] {
    EV_DETECT0 = 4'd0,
    EV_DETECT1 = 4'd1,
    EV_WMARK0  = 4'd2,
    EV_WMARK1  = 4'd3,
    EV_JOB     = 4'd4,
    EV_DMA     = 4'd5,
    EV_BANK    = 4'd6,
    EV_SW      = 4'd7,
    EV_TIMER0  = 4'd8,
    EV_TIMER1  = 4'd9,
    EV_TIMER2  = 4'd10,
    EV_TIMER3  = 4'd11,
    EV_RETRY   = 4'd15
  } event_e;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    event_e             ev;
  } ev_post_t;

  // Kill names a set of groups, held for a whole abort sequence
  typedef struct packed {
    logic                 valid;
    logic [NUM_GROUP-1:0] groups;
  } kill_t;

  typedef enum logic [2:0] {
    AC_SW     = 3'd0,
    AC_MISS   = 3'd1,
    AC_BOUNDS = 3'd2,
    AC_DMA    = 3'd3,
    AC_FAULT  = 3'd4
  } abort_cause_e;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    abort_cause_e       cause;
  } abort_req_t;

  // ===========================================================================
  // Contexts and faults
  // ===========================================================================

  typedef enum logic [2:0] {
    CS_IDLE    = 3'd0,
    CS_READY   = 3'd1,
    CS_RUNNING = 3'd2,
    CS_WAITING = 3'd3,
    CS_HALTED  = 3'd4
  } ctx_state_e;

  typedef enum logic [3:0] {
    FC_NONE       = 4'd0,
    FC_ILLEGAL    = 4'd1,
    FC_MISALIGN   = 4'd2,
    FC_ACCESS     = 4'd3,
    FC_BANK_OWNER = 4'd4,
    FC_BANK_TWICE = 4'd5,
    FC_SCALAR     = 4'd6,
    FC_EBREAK     = 4'd7
  } fault_cause_e;

  // ===========================================================================
  // Instruction set extension
  // ===========================================================================

  localparam logic [6:0] OPC_TASK  = 7'b0001011;  // custom-0
  localparam logic [6:0] OPC_DESC  = 7'b0101011;  // custom-1
  localparam logic [6:0] OPC_LOOP  = 7'b1011011;  // custom-2
  localparam logic [6:0] OPC_ISSUE = 7'b1111011;  // custom-3

  // custom-0 funct3
  localparam logic [2:0] F3_TASK   = 3'd0;
  localparam logic [2:0] F3_BANK   = 3'd1;
  localparam logic [2:0] F3_RESULT = 3'd2;

  // custom-0 funct3 = TASK, funct7
  localparam logic [6:0] F7_YIELD  = 7'd0;
  localparam logic [6:0] F7_WAIT   = 7'd1;
  localparam logic [6:0] F7_VWAIT  = 7'd2;
  localparam logic [6:0] F7_POST   = 7'd3;
  localparam logic [6:0] F7_DONE   = 7'd4;
  localparam logic [6:0] F7_REARM  = 7'd5;
  localparam logic [6:0] F7_ABORT  = 7'd6;

  // custom-1 funct3
  localparam logic [2:0] F3_SETDESC  = 3'd0;
  localparam logic [2:0] F3_SETPARAM = 3'd1;

  // ===========================================================================
  // Controller and scheduler
  // ===========================================================================

  typedef enum logic [2:0] {
    LV_YIELD = 3'd0,
    LV_WAIT  = 3'd1,
    LV_VWAIT = 3'd2,
    LV_RETRY = 3'd3,
    LV_FAULT = 3'd4,
    LV_HALT  = 3'd5
  } leave_e;

  // Controller to scheduler, one record per cycle
  typedef struct packed {
    logic                  leave_valid;
    leave_e                leave_kind;
    logic [CTX_W-1:0]      leave_ctx;
    logic [NUM_EVENT-1:0]  leave_mask;
    logic [NUM_UNIT-1:0]   leave_units;
    logic                  ev_clear_valid;
    logic [CTX_W-1:0]      ev_clear_ctx;
    logic [NUM_EVENT-1:0]  ev_clear_mask;
    logic                  post_valid;
    logic [CTX_W-1:0]      post_ctx;
    logic                  done_valid;
    logic [GROUP_W-1:0]    done_group;
    logic                  rearm_valid;
    logic [GROUP_W-1:0]    rearm_group;
    logic [TIME_W-1:0]     rearm_rel;
    logic                  issue_valid;
    logic [CTX_W-1:0]      issue_ctx;
    unit_e                 issue_unit;
    logic                  bp_hit;
    logic [CTX_W-1:0]      bp_ctx;
    logic                  run_valid;
    logic [CTX_W-1:0]      run_ctx;
  } ctl2sched_t;

  // Scheduler to controller
  typedef struct packed {
    logic                                  run_first;
    logic                                  pick1_valid;
    logic [CTX_W-1:0]                      pick1_ctx;
    logic                                  pick2_valid;
    logic [CTX_W-1:0]                      pick2_ctx;
    logic [NUM_CTX-1:0]                    ready;
    logic [NUM_CTX-1:0]                    park;
    logic [NUM_CTX-1:0]                    restart;
    logic [NUM_CTX-1:0][XLEN-1:0]          restart_pc;
    logic [NUM_CTX-1:0][XLEN-1:0]          restart_sp;
    logic [NUM_CTX-1:0][GROUP_W-1:0]       group;
    logic [NUM_CTX-1:0][EPOCH_W-1:0]       epoch;
    logic [NUM_CTX-1:0]                    armed;
    logic [NUM_CTX-1:0][TIME_W-1:0]        deadline;
    logic [NUM_CTX-1:0][NUM_EVENT-1:0]     pending;
    logic [NUM_CTX-1:0][NUM_UNIT-1:0]      busy;
    logic [NUM_CTX-1:0]                    halt_req;
    logic [NUM_CTX-1:0]                    step;
    logic [TIME_W-1:0]                     now;
  } sched2ctl_t;

  // Word bus: a request is taken when valid and ready are high together, and
  // each taken request gets exactly one response (rvalid) later, in order.
  typedef struct packed {
    logic               valid;
    logic               write;
    logic [ADDR_W-1:0]  addr;
    logic [3:0]         strobe;
    logic [XLEN-1:0]    wdata;
  } bus_req_t;

  typedef struct packed {
    logic               ready;
    logic               rvalid;
    logic [XLEN-1:0]    rdata;
    logic               err;
  } bus_rsp_t;

  // Kill acknowledge vector: one bit per unit in unit order, then ak_mem
  localparam int unsigned NUM_KILL_ACK = NUM_UNIT + 1;
  localparam int unsigned KILL_ACK_MEM = NUM_UNIT;

  // Kill acknowledge bounds, counted from the first kill cycle. A unit has
  // dropped the killed jobs, pulsed drop for a stopped one and raised its
  // acknowledge after KILL_UNIT_MAX cycles, and ak_mem, which waits for those
  // drops, after KILL_ACK_MAX. Two sequences fit the 64-cycle release.
  localparam int unsigned KILL_UNIT_MAX = 8;
  localparam int unsigned KILL_ACK_MAX  = 24;

  // Interrupt status bits
  localparam int unsigned NUM_IRQ      = 6;
  localparam int unsigned IRQ_ABORT    = 0;
  localparam int unsigned IRQ_MISS     = 1;
  localparam int unsigned IRQ_FAULT    = 2;
  localparam int unsigned IRQ_DEBUG    = 3;
  localparam int unsigned IRQ_OVERFLOW = 4;
  localparam int unsigned IRQ_SWIRQ    = 5;

  // Register space offsets from REG_BASE, one range per owner
  localparam logic [11:0] REG_GLOBAL_OFF = 12'h000;
  localparam logic [11:0] REG_CTX_OFF    = 12'h100;
  localparam logic [11:0] REG_BP_OFF     = 12'h300;
  localparam logic [11:0] REG_GROUP_OFF  = 12'h400;
  localparam logic [11:0] REG_TIMER_OFF  = 12'h800;
  localparam logic [11:0] REG_CAP_OFF    = 12'h900;
  localparam logic [11:0] REG_BANK_OFF   = 12'hA00;
  localparam logic [11:0] REG_DMA_OFF    = 12'hB00;

  // Breakpoints from the run control registers
  localparam int unsigned NUM_BP = 4;

  typedef struct packed {
    logic [NUM_BP-1:0]              enable;
    logic [NUM_BP-1:0]              ctx_match;
    logic [NUM_BP-1:0][CTX_W-1:0]   ctx;
    logic [NUM_BP-1:0][XLEN-1:0]    pc;
  } bp_cfg_t;

  // Fault record of one context
  typedef struct packed {
    fault_cause_e     cause;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  value;
  } fault_rec_t;

  // Retire trace, one record per retired instruction, read by testbenches
  typedef struct packed {
    logic               valid;
    logic [CTX_W-1:0]   ctx;
    logic [XLEN-1:0]    pc;
    logic [XLEN-1:0]    insn;
    logic               rd_we;
    logic [4:0]         rd;
    logic [XLEN-1:0]    rd_value;
    logic               mem_we;
    logic [ADDR_W-1:0]  mem_addr;
    logic [3:0]         mem_strobe;
    logic [XLEN-1:0]    mem_wdata;
  } retire_t;

  // Completion trace, one record per result-slot write, read by testbenches
  typedef struct packed {
    logic valid;
    cpl_t rec;
  } cpl_trace_t;

  // Abort trace, first cycle and restart cycle of each sequence, read by
  // testbenches. A sequence aborts a set of groups, each with its own cause.
  typedef struct packed {
    logic                             first_valid;
    logic [NUM_GROUP-1:0]             first_groups;
    abort_cause_e [NUM_GROUP-1:0]     cause;
    logic                             restart_valid;
    logic [NUM_GROUP-1:0]             restart_groups;
  } abort_trace_t;

  // Scalar bank access (controller and APB)
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [3:0]          strobe;
    logic [BANK_W-1:0]   bank;
    logic [WORD_AW-1:0]  word;
    logic [CWORD_W-1:0]  wdata;
    logic                debug;
    logic [GROUP_W-1:0]  group;
  } scalar_req_t;

  typedef struct packed {
    logic                ready;
    logic                rvalid;
    logic [CWORD_W-1:0]  rdata;
    logic                deny;
    logic                wait_handover;
  } scalar_rsp_t;

  // Capture write from the front end, one per sample port
  typedef struct packed {
    logic               valid;
    logic [BANK_W-1:0]  bank;
    logic [WORD_AW-1:0] word;
    logic [CWORD_W-1:0] data;
  } cap_wr_t;

  // Capture trace, read by testbenches. Record p is sample port p, in the
  // cycle in which ak_mem writes its bank.
  typedef struct packed {
    logic               valid;
    logic [CHAN_W-1:0]  chan;
    logic [BANK_W-1:0]  bank;
    logic [WORD_AW-1:0] word;
    logic [CWORD_W-1:0] data;
  } cap_trace_wr_t;

  typedef struct packed {
    cap_trace_wr_t [NUM_SPORT-1:0]                wr;
    logic          [NUM_CHAN-1:0][NUM_SPORT-1:0]  drop;
    logic          [NUM_CHAN-1:0]                 live;
  } capture_trace_t;

  // Capture ring ownership request from the front end, one per channel.
  // BIND: each bank of the mask that is FREE becomes owner and home = channel.
  // HAND: every bank owned by the channel goes to the group.
  // UNBIND: each bank whose home is the channel gets home FREE, and owner
  // FREE where the channel still owns it.
  typedef enum logic [1:0] {
    COP_BIND   = 2'd0,
    COP_HAND   = 2'd1,
    COP_UNBIND = 2'd2
  } cap_op_e;

  typedef struct packed {
    logic                valid;
    cap_op_e             op;
    logic [NUM_BANK-1:0] banks;
    logic [GROUP_W-1:0]  group;
  } cap_own_t;

  // Per-bank status that issue logic reads
  typedef struct packed {
    owner_t              owner;
    owner_t              owner_final;
    owner_t              home;
    logic [TICKET_W-1:0] ticket_next;
    logic [TICKET_W-1:0] ticket_serve;
    logic                ticket_full;
    logic                quiet;
  } bank_stat_t;

endpackage
