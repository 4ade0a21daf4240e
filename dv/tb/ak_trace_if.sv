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
`ifdef AK_TB_CAPTURE
  capture_trace_t              cap;
  bank_stat_t [NUM_BANK-1:0]   bank_stat;
`endif

  clocking cb @(posedge clk);
    default input #1step;
    input rec, cpl, abt, irq, rst_n;
`ifdef AK_TB_CAPTURE
    input cap, bank_stat;
`endif
  endclocking

endinterface
