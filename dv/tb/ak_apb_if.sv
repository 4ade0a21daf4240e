// =============================================================================
// ak_apb_if.sv : APB4 manager-side signals
// =============================================================================

interface ak_apb_if
  import ak_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic              pready;
  logic [31:0]       prdata;
  logic              pslverr;

  clocking cb @(posedge clk);
    default input #1step output #100ps;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input  pready, prdata, pslverr, rst_n;
  endclocking

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

  // Manager side, so a driver fault is not blamed on the design. The held
  // checks sample rst_n at their start, because disable iff reads its current
  // value, which the clocking block has already raised at the edge of a reset
  // of one cycle.
  a_enable_after_setup : assert property (
    @(posedge clk) disable iff (!rst_n)
    (rst_n && psel && !penable) |=> (psel && penable)
  ) else ak_tb_pkg::ak_tb_log::error("apb: setup phase not followed by access phase");

  a_hold_in_access : assert property (
    @(posedge clk) disable iff (!rst_n)
    (rst_n && psel && penable && !pready) |=>
      (psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb))
  ) else ak_tb_pkg::ak_tb_log::error("apb: request changed while waiting for pready");

  // Subordinate side
  a_no_x_ready : assert property (
    @(posedge clk) disable iff (!rst_n)
    psel |-> !$isunknown(pready)
  ) else ak_tb_pkg::ak_tb_log::error("apb: pready unknown during a transfer");

  // Read data may be unknown, because memories are not cleared by reset
  a_no_x_response : assert property (
    @(posedge clk) disable iff (!rst_n)
    (psel && penable && pready) |-> !$isunknown(pslverr)
  ) else ak_tb_pkg::ak_tb_log::error("apb: PSLVERR unknown at completion");

endinterface
