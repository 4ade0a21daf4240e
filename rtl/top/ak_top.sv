// =============================================================================
// ak_top.sv : Angklung-BBP top level
// =============================================================================

module ak_top
  import ak_pkg::*;
(
  // Clock and reset
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  // Sample ports
  input  logic [NUM_SPORT-1:0]            i_sample_valid,
  input  logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_i,
  input  logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_q,

  // Gain words
  output logic [NUM_GAIN-1:0][GAIN_W-1:0] o_gain_word,
  output logic                            o_gain_strobe,

  // APB4 subordinate
  input  logic                            i_apb_psel,
  input  logic                            i_apb_penable,
  input  logic                            i_apb_pwrite,
  input  logic [ADDR_W-1:0]               i_apb_paddr,
  input  logic [31:0]                     i_apb_pwdata,
  input  logic [3:0]                      i_apb_pstrb,
  input  logic [2:0]                      i_apb_pprot,
  output logic                            o_apb_pready,
  output logic [31:0]                     o_apb_prdata,
  output logic                            o_apb_pslverr,

  // AXI4 manager, write address
  output logic                            o_axi_awvalid,
  input  logic                            i_axi_awready,
  output logic [3:0]                      o_axi_awid,
  output logic [31:0]                     o_axi_awaddr,
  output logic [7:0]                      o_axi_awlen,
  output logic [2:0]                      o_axi_awsize,
  output logic [1:0]                      o_axi_awburst,

  // AXI4 manager, write data
  output logic                            o_axi_wvalid,
  input  logic                            i_axi_wready,
  output logic [127:0]                    o_axi_wdata,
  output logic [15:0]                     o_axi_wstrb,
  output logic                            o_axi_wlast,

  // AXI4 manager, write response
  input  logic                            i_axi_bvalid,
  output logic                            o_axi_bready,
  input  logic [3:0]                      i_axi_bid,
  input  logic [1:0]                      i_axi_bresp,

  // AXI4 manager, read address
  output logic                            o_axi_arvalid,
  input  logic                            i_axi_arready,
  output logic [3:0]                      o_axi_arid,
  output logic [31:0]                     o_axi_araddr,
  output logic [7:0]                      o_axi_arlen,
  output logic [2:0]                      o_axi_arsize,
  output logic [1:0]                      o_axi_arburst,

  // AXI4 manager, read data
  input  logic                            i_axi_rvalid,
  output logic                            o_axi_rready,
  input  logic [3:0]                      i_axi_rid,
  input  logic [127:0]                    i_axi_rdata,
  input  logic [1:0]                      i_axi_rresp,
  input  logic                            i_axi_rlast,

  // Interrupt
  output logic                            o_irq
);

endmodule
