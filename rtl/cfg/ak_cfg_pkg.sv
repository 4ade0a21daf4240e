// =============================================================================
// ak_cfg_pkg.sv : global and breakpoint register layout
// =============================================================================

package ak_cfg_pkg;

  import ak_pkg::*;

  localparam logic [XLEN-1:0] CFG_ID = 32'h414B_0100;

  // ===========================================================================
  // Global registers, from REG_GLOBAL_OFF
  // ===========================================================================

  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CTRL = 8'h04;
  localparam logic [7:0] REG_STATUS = 8'h08;
  localparam logic [7:0] REG_TIME = 8'h0C;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] REG_IRQ_SET = 8'h18;
  localparam logic [7:0] REG_POST = 8'h1C;

  // CTRL and STATUS bits
  localparam int unsigned CTRL_DMA_STOP = 0;
  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_DMA_IDLE = 1;
  localparam int unsigned STATUS_SCHED_IDLE = 2;

  // ===========================================================================
  // Breakpoint registers, 0x10 apart from REG_BP_OFF
  // ===========================================================================

  localparam logic [3:0] BP_PC = 4'h0;
  localparam logic [3:0] BP_CTRL = 4'h4;

  // ===========================================================================
  // Address regions
  // ===========================================================================

  typedef enum logic [2:0] {
    RGN_NONE = 3'd0,
    RGN_TCM  = 3'd1,
    RGN_BANK = 3'd2,
    RGN_REG  = 3'd3
  } region_e;

  typedef enum logic [2:0] {
    DST_LOCAL = 3'd0,
    DST_SCHED = 3'd1,
    DST_DFE   = 3'd2,
    DST_MEM   = 3'd3,
    DST_NONE  = 3'd4
  } dest_e;

endpackage
