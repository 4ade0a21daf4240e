// =============================================================================
// tb.sv : Angklung-BBP top-level testbench
// =============================================================================

module tb;
  import ak_pkg::*;
  import ak_tb_pkg::*;

  localparam realtime HALF_PERIOD    = 1.389ns;
  localparam longint  DEFAULT_CYCLES = 400000;

  logic clk;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  ak_sys_if    sys (.clk(clk));
  ak_apb_if    apb (.clk(clk), .rst_n(sys.rst_n));
  ak_axi_if    axi (.clk(clk), .rst_n(sys.rst_n));
  ak_sample_if smp (.clk(clk), .rst_n(sys.rst_n));
  ak_trace_if  trc (.clk(clk), .rst_n(sys.rst_n));

  // ===========================================================================
  // Design under test
  // ===========================================================================

  ak_top u_dut (
    .i_clk         (clk),
    .i_rst_n       (sys.rst_n),
    .i_sample_valid(smp.valid),
    .i_sample_i    (smp.sample_i),
    .i_sample_q    (smp.sample_q),
    .o_gain_word   (smp.gain_word),
    .o_gain_strobe (smp.gain_strobe),
    .i_apb_psel    (apb.psel),
    .i_apb_penable (apb.penable),
    .i_apb_pwrite  (apb.pwrite),
    .i_apb_paddr   (apb.paddr),
    .i_apb_pwdata  (apb.pwdata),
    .i_apb_pstrb   (apb.pstrb),
    .i_apb_pprot   (apb.pprot),
    .o_apb_pready  (apb.pready),
    .o_apb_prdata  (apb.prdata),
    .o_apb_pslverr (apb.pslverr),
    .o_axi_awvalid (axi.awvalid),
    .i_axi_awready (axi.awready),
    .o_axi_awid    (axi.awid),
    .o_axi_awaddr  (axi.awaddr),
    .o_axi_awlen   (axi.awlen),
    .o_axi_awsize  (axi.awsize),
    .o_axi_awburst (axi.awburst),
    .o_axi_wvalid  (axi.wvalid),
    .i_axi_wready  (axi.wready),
    .o_axi_wdata   (axi.wdata),
    .o_axi_wstrb   (axi.wstrb),
    .o_axi_wlast   (axi.wlast),
    .i_axi_bvalid  (axi.bvalid),
    .o_axi_bready  (axi.bready),
    .i_axi_bid     (axi.bid),
    .i_axi_bresp   (axi.bresp),
    .o_axi_arvalid (axi.arvalid),
    .i_axi_arready (axi.arready),
    .o_axi_arid    (axi.arid),
    .o_axi_araddr  (axi.araddr),
    .o_axi_arlen   (axi.arlen),
    .o_axi_arsize  (axi.arsize),
    .o_axi_arburst (axi.arburst),
    .i_axi_rvalid  (axi.rvalid),
    .o_axi_rready  (axi.rready),
    .i_axi_rid     (axi.rid),
    .i_axi_rdata   (axi.rdata),
    .i_axi_rresp   (axi.rresp),
    .i_axi_rlast   (axi.rlast),
    .o_irq         (trc.irq)
  );

  // The port-only shell has no traces, so they read as idle there.
`ifdef AK_TB_SHELL
  assign trc.rec = '0;
  assign trc.cpl = '0;
  assign trc.abt = '0;
`else
  assign trc.rec = u_dut.retire_trace;
  assign trc.cpl = u_dut.cpl_trace;
  assign trc.abt = u_dut.abort_trace;
`endif
`ifdef AK_TB_CAPTURE
  assign trc.cap       = u_dut.capture_trace;
  assign trc.bank_stat = u_dut.bank_stat;
`endif

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================

  longint max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_CYCLES;
  end

  longint cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) begin
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
    end
  end

  assign sys.cycle = 64'(cycles);

  // ===========================================================================
  // Outputs during reset
  // ===========================================================================

  // Handshake outputs must be low in every cycle in which i_rst_n is low, so
  // that no transfer completes at the edge that samples it. Level outputs
  // are checked from the cycle after that edge. Checks start once the first
  // edge has passed, because no output has a defined value before it.
  bit started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_reset_apb : assert property (@(posedge clk) (started && !sys.rst_n) |-> !apb.pready)
  else ak_tb_pkg::ak_tb_log::error("reset: o_apb_pready high while i_rst_n low");

  a_reset_axi : assert property (
    @(posedge clk) (started && !sys.rst_n) |-> !(axi.awvalid || axi.wvalid || axi.arvalid)
  ) else ak_tb_pkg::ak_tb_log::error("reset: AXI valid high while i_rst_n low");

  a_reset_gain : assert property (
    @(posedge clk) (started && !sys.rst_n && $past(!sys.rst_n)) |->
      (!smp.gain_strobe && smp.gain_word == '0)
  ) else ak_tb_pkg::ak_tb_log::error("reset: gain strobe or word not idle in reset");

  a_reset_irq : assert property (
    @(posedge clk) (started && !sys.rst_n && $past(!sys.rst_n)) |-> !trc.irq
  ) else ak_tb_pkg::ak_tb_log::error("reset: o_irq high in reset");

  // ===========================================================================
  // Outputs after reset
  // ===========================================================================

  a_known_outputs : assert property (
    @(posedge clk) disable iff (!sys.rst_n)
    !$isunknown({apb.pready, axi.awvalid, axi.wvalid, axi.arvalid, axi.bready, axi.rready,
                 smp.gain_strobe, smp.gain_word, trc.irq, trc.rec.valid})
  ) else ak_tb_pkg::ak_tb_log::error("outputs: control output unknown out of reset");

  a_gain_strobe : assert property (
    @(posedge clk) disable iff (!sys.rst_n)
    $past(sys.rst_n) |-> (smp.gain_strobe == (smp.gain_word != $past(smp.gain_word)))
  ) else ak_tb_pkg::ak_tb_log::error("gain: o_gain_strobe does not mark exactly the cycles in which a word changes");

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_apb_wait : cover property (
    @(posedge clk) disable iff (!sys.rst_n)
    (apb.psel && apb.penable && !apb.pready) ##1 apb.pready
  );

  c_apb_error : cover property (
    @(posedge clk) disable iff (!sys.rst_n) apb.psel && apb.penable && apb.pready && apb.pslverr
  );

  c_reset_in_access : cover property (
    @(posedge clk) (sys.rst_n && apb.psel && apb.penable && !apb.pready) ##1 !sys.rst_n
  );

  c_first_cycle_setup : cover property (
    @(posedge clk) !sys.rst_n ##1 (sys.rst_n && apb.psel && !apb.penable)
  );

  c_first_cycle_sample : cover property (
    @(posedge clk) !sys.rst_n ##1 (sys.rst_n && smp.valid != '0)
  );

  c_all_ports : cover property (@(posedge clk) disable iff (!sys.rst_n) &smp.valid);

  c_gain_strobe : cover property (@(posedge clk) disable iff (!sys.rst_n) smp.gain_strobe);

  c_irq : cover property (@(posedge clk) disable iff (!sys.rst_n) trc.irq);

  c_completion : cover property (@(posedge clk) disable iff (!sys.rst_n) trc.cpl.valid);

  c_abort : cover property (@(posedge clk) disable iff (!sys.rst_n) trc.abt.restart_valid);

  c_custom_retire : cover property (
    @(posedge clk) disable iff (!sys.rst_n)
    trc.rec.valid && trc.rec.insn[1:0] == 2'b11 &&
      trc.rec.insn[6:0] inside {OPC_TASK, OPC_DESC, OPC_LOOP, OPC_ISSUE}
  );

  c_compressed_retire : cover property (
    @(posedge clk) disable iff (!sys.rst_n) trc.rec.valid && trc.rec.insn[1:0] != 2'b11
  );

  property p_context_switch;
    logic [CTX_W-1:0] first;
    @(posedge clk) disable iff (!sys.rst_n)
    (trc.rec.valid, first = trc.rec.ctx) ##[1:8] (trc.rec.valid && trc.rec.ctx != first);
  endproperty

  c_context_switch : cover property (p_context_switch);

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    automatic ak_tb_env env;

    sys.rst_n = 1'b0;
    env = new(sys, apb, axi, smp, trc);
    env.run();
    $finish;
  end

endmodule
