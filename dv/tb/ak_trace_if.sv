// =============================================================================
// ak_trace_if.sv : retire, completion and abort traces, interrupt
// =============================================================================

interface ak_trace_if
  import ak_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  retire_t      rec;
  cpl_trace_t   cpl;
  abort_trace_t abt;
  logic         irq;

  clocking cb @(posedge clk);
    default input #1step;
    input rec, cpl, abt, irq, rst_n;
  endclocking

endinterface
