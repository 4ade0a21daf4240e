// =============================================================================
// ak_ctl_pkg.sv : controller internal types
// =============================================================================

package ak_ctl_pkg;

  import ak_pkg::*;

  // ===========================================================================
  // Instruction classes
  // ===========================================================================

  typedef enum logic [4:0] {
    K_ALU      = 5'd0,
    K_BRANCH   = 5'd1,
    K_JAL      = 5'd2,
    K_JALR     = 5'd3,
    K_LOAD     = 5'd4,
    K_STORE    = 5'd5,
    K_MUL      = 5'd6,
    K_DIV      = 5'd7,
    K_CSR      = 5'd8,
    K_NOP      = 5'd9,
    K_EBREAK   = 5'd10,
    K_ILLEGAL  = 5'd11,
    K_YIELD    = 5'd12,
    K_WAIT     = 5'd13,
    K_VWAIT    = 5'd14,
    K_POST     = 5'd15,
    K_DONE     = 5'd16,
    K_REARM    = 5'd17,
    K_ABORT    = 5'd18,
    K_OWN      = 5'd19,
    K_VRES     = 5'd20,
    K_SETDESC  = 5'd21,
    K_SETPARAM = 5'd22,
    K_LOOP     = 5'd23,
    K_ISSUE    = 5'd24
  } kind_e;

  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_SLL  = 4'd2,
    ALU_SLT  = 4'd3,
    ALU_SLTU = 4'd4,
    ALU_XOR  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_OR   = 4'd8,
    ALU_AND  = 4'd9,
    ALU_B    = 4'd10
  } alu_op_e;

  typedef enum logic [1:0] {
    SRC_A_REG  = 2'd0,
    SRC_A_PC   = 2'd1,
    SRC_A_ZERO = 2'd2
  } src_a_e;

  // ===========================================================================
  // Decoded instruction
  // ===========================================================================

  typedef struct packed {
    kind_e       kind;
    alu_op_e     alu_op;
    src_a_e      src_a;
    logic        src_b_imm;
    logic [31:0] imm;
    logic [4:0]  rs1;
    logic [4:0]  rs2;
    logic [4:0]  rd;
    logic        use_rs1;
    logic        use_rs2;
    logic        rd_we;
    logic [2:0]  funct3;
    logic [6:0]  funct7;
    logic [11:0] csr;
  } dec_t;

  // ===========================================================================
  // Memory regions seen by loads and stores
  // ===========================================================================

  typedef enum logic [1:0] {
    RG_DTCM = 2'd0,
    RG_REG  = 2'd1,
    RG_BANK = 2'd2
  } region_e;

  // ===========================================================================
  // Divider operations (funct3 of the M extension minus 4)
  // ===========================================================================

  typedef enum logic [1:0] {
    DIV_S = 2'd0,
    DIV_U = 2'd1,
    REM_S = 2'd2,
    REM_U = 2'd3
  } div_op_e;

  // ===========================================================================
  // CSR numbers
  // ===========================================================================

  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_TIMEH = 12'hC81;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_GROUP = 12'hFC0;
  localparam logic [11:0] CSR_EPOCH = 12'hFC1;

  // ===========================================================================
  // Memory sizes
  // ===========================================================================

  localparam int unsigned ITCM_ROWS = 2048;
  localparam int unsigned DTCM_ROWS = 2048;
  localparam int unsigned TCM_AW = 11;

  // ===========================================================================
  // Pipeline stage contents
  // ===========================================================================

  typedef enum logic [2:0] {
    M_ALU   = 3'd0,
    M_LOAD  = 3'd1,
    M_STORE = 3'd2,
    M_RMW   = 3'd3,
    M_BUS   = 3'd4,
    M_MUL   = 3'd5
  } mem_kind_e;

  typedef struct packed {
    logic               valid;
    logic [CTX_W-1:0]   ctx;
    logic [XLEN-1:0]    pc;
    logic [XLEN-1:0]    insn;
    logic               compressed;
    logic               fetch_fault;
    dec_t               dec;
    logic [XLEN-1:0]    rs1_val;
    logic [XLEN-1:0]    rs2_val;
    logic               fast;
    logic               loop_dec;
    logic               loop_level;
    logic               pseudo;
    logic [1:0][XLEN:0] mul_op;
  } ex_t;

  typedef struct packed {
    logic                            valid;
    logic [CTX_W-1:0]                ctx;
    logic [XLEN-1:0]                 pc;
    logic [XLEN-1:0]                 insn;
    mem_kind_e                       kind;
    logic                            rd_we;
    logic [4:0]                      rd;
    logic [XLEN-1:0]                 result;
    logic                            bus_reg;
    logic                            write;
    logic [ADDR_W-1:0]               addr;
    logic [2:0]                      funct3;
    logic [3:0]                      strobe;
    logic [XLEN-1:0]                 wdata;
    logic [3:0][33:0]                partial;
    logic                            loop_dec;
    logic                            loop_level;
    logic                            is_issue;
    logic [UNIT_W-1:0]               unit;
    logic [NUM_DESC-1:0]             bank_valid;
    logic [NUM_DESC-1:0][BANK_W-1:0] banks;
  } mem_t;

  typedef struct packed {
    logic              valid;
    logic [CTX_W-1:0]  ctx;
    logic [XLEN-1:0]   pc;
    logic [XLEN-1:0]   insn;
    logic              rd_we;
    logic [4:0]        rd;
    logic [XLEN-1:0]   value;
    logic              mem_we;
    logic [ADDR_W-1:0] addr;
    logic [3:0]        strobe;
    logic [XLEN-1:0]   wdata;
  } wb_t;

  // ===========================================================================
  // Loop count step of one cycle
  // ===========================================================================

  typedef enum logic [1:0] {
    STEP_KEEP = 2'd0,
    STEP_DOWN = 2'd1,
    STEP_UP1  = 2'd2,
    STEP_UP2  = 2'd3
  } loop_step_e;

endpackage
