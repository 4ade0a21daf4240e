// =============================================================================
// ak_sys_if.sv : testbench clock, reset and cycle count
// =============================================================================

interface ak_sys_if (
  input logic clk
);

  logic        rst_n;
  logic [63:0] cycle;

  clocking cb @(posedge clk);
    default input #1step output #100ps;
    output rst_n;
    input  cycle;
  endclocking

endinterface
