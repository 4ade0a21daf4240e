// =============================================================================
// ak_axi_if.sv : AXI4 128-bit bus between DMA and memory model
// =============================================================================

interface ak_axi_if (
  input logic clk,
  input logic rst_n
);

  logic         awvalid;
  logic         awready;
  logic [3:0]   awid;
  logic [31:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [3:0]   bid;
  logic [1:0]   bresp;
  logic         arvalid;
  logic         arready;
  logic [3:0]   arid;
  logic [31:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         rvalid;
  logic         rready;
  logic [3:0]   rid;
  logic [127:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;

  clocking cb @(posedge clk);
    default input #1step output #100ps;
    output awready, wready, bvalid, bid, bresp, arready, rvalid, rid, rdata, rresp, rlast;
    input  awvalid, awid, awaddr, awlen, awsize, awburst;
    input  wvalid, wdata, wstrb, wlast, bready;
    input  arvalid, arid, araddr, arlen, arsize, arburst, rready;
    input  rst_n;
  endclocking

  // ===========================================================================
  // Manager-side protocol checks
  // ===========================================================================

  // The held checks sample rst_n at their start, because disable iff reads its
  // current value, which the clocking block has already raised at the edge of
  // a reset of one cycle
  a_aw_stable : assert property (
    @(posedge clk) disable iff (!rst_n)
    (rst_n && awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  ) else ak_tb_pkg::ak_tb_log::error("axi: AW dropped or changed before awready");

  a_w_stable : assert property (
    @(posedge clk) disable iff (!rst_n)
    (rst_n && wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast}))
  ) else ak_tb_pkg::ak_tb_log::error("axi: W dropped or changed before wready");

  a_ar_stable : assert property (
    @(posedge clk) disable iff (!rst_n)
    (rst_n && arvalid && !arready) |=> (arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  ) else ak_tb_pkg::ak_tb_log::error("axi: AR dropped or changed before arready");

  a_burst_form : assert property (
    @(posedge clk) disable iff (!rst_n)
    (arvalid |-> (arburst == 2'b01 && arsize == 3'd4)) and
    (awvalid |-> (awburst == 2'b01 && awsize == 3'd4))
  ) else ak_tb_pkg::ak_tb_log::error("axi: burst not INCR of 16-byte beats");

  a_no_4k_cross_ar : assert property (
    @(posedge clk) disable iff (!rst_n)
    arvalid |-> ((araddr[11:0] + ({4'd0, arlen} + 12'd1) * 12'd16) <= 13'h1000)
  ) else ak_tb_pkg::ak_tb_log::error("axi: read burst crosses a 4 KB boundary");

  a_no_4k_cross_aw : assert property (
    @(posedge clk) disable iff (!rst_n)
    awvalid |-> ((awaddr[11:0] + ({4'd0, awlen} + 12'd1) * 12'd16) <= 13'h1000)
  ) else ak_tb_pkg::ak_tb_log::error("axi: write burst crosses a 4 KB boundary");

endinterface
