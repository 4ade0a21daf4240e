// =============================================================================
// tb_gate.sv : port-only testbench for the synthesized netlist
// =============================================================================

module tb_gate;
  import ak_pkg::*;
  import ak_tb_pkg::*;
  import ak_gate_pkg::*;

  localparam realtime HALF_PERIOD    = 1.389ns;
  localparam longint  DEFAULT_CYCLES = 200000;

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

  // The netlist has no traces. The retire monitor still runs on the idle
  // trace, because the scoreboard takes APB transfers at its edges.
  assign trc.rec = '0;
  assign trc.cpl = '0;
  assign trc.abt = '0;

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================

  longint max_cycles;
  longint cycles = 0;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_CYCLES;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) begin
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
    end
  end

  assign sys.cycle = 64'(cycles);

  // ===========================================================================
  // Control outputs from the second edge in reset on
  // ===========================================================================

  // The design starts from X. Every register is reset at the first edge that
  // samples i_rst_n low, so from the second edge on every control output must
  // be known, and the handshake outputs low for as long as reset is held.
  logic [8:0] control;
  int         edges = 0;
  int         known_checks = 0;

  assign control = {apb.pready, apb.pslverr, axi.awvalid, axi.wvalid, axi.arvalid, axi.bready,
                    axi.rready, trc.irq, smp.gain_strobe};

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges == 0) begin
      ak_tb_log::info($sformatf("outputs: control outputs before the first edge %b", control));
    end
    if (edges >= 1) begin
      known_checks <= known_checks + 1;
      if ($isunknown(control)) begin
        ak_tb_log::error($sformatf(
            "outputs: control output unknown at edge %0d (pready pslverr awvalid wvalid arvalid bready rready irq gain_strobe = %b)",
            edges, control));
      end
      if (!sys.rst_n && (apb.pready !== 1'b0 || axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 ||
                         axi.arvalid !== 1'b0 || axi.bready !== 1'b0 || axi.rready !== 1'b0)) begin
        ak_tb_log::error($sformatf("reset: handshake output not low in reset at edge %0d (%b)", edges,
                                   control));
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    automatic ak_tb_env env;
    automatic ak_tb_test test;
    automatic string name = "reset_known";

    void'($value$plusargs("gate_test=%s", name));
    sys.rst_n = 1'b0;
    env = new(sys, apb, axi, smp, trc);
    env.apb.init();
    env.axi.init();
    env.samples.init();
    fork
      env.axi.run();
      env.samples.run();
      env.retire_mon.run();
      env.gain_mon.run();
    join_none

    case (name)
      "fft_capture": begin
        automatic ak_gate_fft_capture fft = new(env);
        test = fft;
      end
      "reset_known": begin
        automatic ak_gate_reset_known known = new(env);
        test = known;
      end
      default: ak_tb_log::error($sformatf("no gate-level test named %s", name));
    endcase
    ak_tb_log::test_name = name;
    if (test != null) begin
      test.body();
      env.wait_cycles(20);
    end
    ak_tb_log::check(known_checks > 16, "outputs: control outputs were not checked");
    ak_tb_log::info(env.axi.text());
    ak_tb_log::info($sformatf("outputs: control outputs checked at %0d edges", known_checks));
    ak_tb_log::summary(env.cfg.seed_name);
    $finish;
  end

endmodule
