// =============================================================================
// ak_tb_regs.svh : register addresses used by the testbench
// =============================================================================

class ak_tb_regs;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  localparam bit [ADDR_W-1:0] ID             = 20'h2_0000;
  localparam bit [ADDR_W-1:0] CTRL           = 20'h2_0004;
  localparam bit [ADDR_W-1:0] STATUS         = 20'h2_0008;
  localparam bit [ADDR_W-1:0] TIME           = 20'h2_000C;
  localparam bit [ADDR_W-1:0] IRQ_STATUS     = 20'h2_0010;
  localparam bit [ADDR_W-1:0] IRQ_ENABLE     = 20'h2_0014;
  localparam bit [ADDR_W-1:0] IRQ_SET        = 20'h2_0018;
  localparam bit [ADDR_W-1:0] POST           = 20'h2_001C;

  localparam bit [31:0]       ID_VALUE       = 32'h414B_0100;

  // ===========================================================================
  // Context registers
  // ===========================================================================

  localparam bit [ADDR_W-1:0] CTX_BASE       = 20'h2_0100;
  localparam int unsigned     CTX_STRIDE     = 32'h40;

  localparam bit [7:0]        CTX_CTRL       = 8'h00;
  localparam bit [7:0]        CTX_STATUS     = 8'h04;
  localparam bit [7:0]        CTX_PC         = 8'h08;
  localparam bit [7:0]        CTX_SP         = 8'h0C;
  localparam bit [7:0]        CTX_GROUP      = 8'h10;
  localparam bit [7:0]        CTX_WAKE       = 8'h14;
  localparam bit [7:0]        CTX_CYCLES     = 8'h18;
  localparam bit [7:0]        CTX_EVENTS     = 8'h1C;
  localparam bit [7:0]        CTX_FAULT_CAUSE = 8'h20;
  localparam bit [7:0]        CTX_FAULT_PC   = 8'h24;
  localparam bit [7:0]        CTX_FAULT_VALUE = 8'h28;
  localparam bit [7:0]        CTX_JOBS       = 8'h2C;

  localparam bit [31:0]       CTX_CTRL_START = 32'h1;

  static function bit [ADDR_W-1:0] ctx_reg(int ctx, bit [7:0] offset);
    return CTX_BASE + ADDR_W'(ctx * CTX_STRIDE) + ADDR_W'(offset);
  endfunction

  // ===========================================================================
  // Task groups
  // ===========================================================================

  localparam bit [ADDR_W-1:0] GRP_BASE       = 20'h2_0400;
  localparam int unsigned     GRP_STRIDE     = 32'h20;

  localparam bit [7:0]        GRP_DEADLINE   = 8'h00;
  localparam bit [7:0]        GRP_SCHED      = 8'h04;
  localparam bit [7:0]        GRP_ABS        = 8'h08;
  localparam bit [7:0]        GRP_STATUS     = 8'h0C;
  localparam bit [7:0]        GRP_MISSES     = 8'h10;
  localparam bit [7:0]        GRP_ABORTS     = 8'h14;
  localparam bit [7:0]        GRP_MIN_SLACK  = 8'h18;
  localparam bit [7:0]        GRP_CMD        = 8'h1C;

  static function bit [ADDR_W-1:0] grp_reg(int group, bit [7:0] offset);
    return GRP_BASE + ADDR_W'(group * GRP_STRIDE) + ADDR_W'(offset);
  endfunction

  // ===========================================================================
  // Capture channels
  // ===========================================================================

  localparam bit [ADDR_W-1:0] CAP_BASE       = 20'h2_0900;
  localparam int unsigned     CAP_STRIDE     = 32'h40;

  localparam bit [7:0]        CAP_CTRL       = 8'h00;
  localparam bit [7:0]        CAP_CFG        = 8'h04;
  localparam bit [7:0]        CAP_BANKS      = 8'h08;
  localparam bit [7:0]        CAP_PRE        = 8'h0C;
  localparam bit [7:0]        CAP_WMARK      = 8'h10;
  localparam bit [7:0]        CAP_TRIG       = 8'h14;
  localparam bit [7:0]        CAP_REL        = 8'h18;
  localparam bit [7:0]        CAP_WRIDX      = 8'h1C;
  localparam bit [7:0]        CAP_TRIGIDX    = 8'h20;
  localparam bit [7:0]        CAP_FILL       = 8'h24;
  localparam bit [7:0]        CAP_DROP       = 8'h28;
  localparam bit [7:0]        CAP_STAT       = 8'h2C;

  localparam bit [ADDR_W-1:0] GAIN           = 20'h2_0980;

  static function bit [ADDR_W-1:0] cap_reg(int chan, bit [7:0] offset);
    return CAP_BASE + ADDR_W'(chan * CAP_STRIDE) + ADDR_W'(offset);
  endfunction

  // ===========================================================================
  // Memories
  // ===========================================================================

  static function bit [ADDR_W-1:0] bank_word(int bank, int word);
    return BANK_BASE + ADDR_W'(bank * 32'h1000) + ADDR_W'(4 * word);
  endfunction

endclass
