// =============================================================================
// tb_top_smoke.sv : top-level sanity run through APB
// =============================================================================

`timescale 1ns / 1ps

module tb_top_smoke;

  import ak_pkg::*;

  localparam int WATCHDOG = 60000;

  localparam logic [19:0] A_DTCM = 20'h1_0000;
  localparam logic [19:0] A_CTX0 = 20'h2_0100;
  localparam logic [19:0] A_GRP1 = 20'h2_0420;
  localparam logic [19:0] A_CAP0 = 20'h2_0900;
  localparam logic [19:0] A_BANK = 20'h8_0000;
  localparam int RING_BANK = 2;
  localparam int PRE = 16;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [NUM_SPORT-1:0]             sample_valid;
  logic [NUM_SPORT-1:0][ ADC_W-1:0] sample_i;
  logic [NUM_SPORT-1:0][ ADC_W-1:0] sample_q;
  logic [ NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                             gain_strobe;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic [         19:0]             paddr;
  logic [         31:0]             pwdata;
  logic [          3:0]             pstrb;
  logic                             pready;
  logic [         31:0]             prdata;
  logic                             pslverr;
  logic                             irq;

  logic                             awvalid;
  logic [          3:0]             awid;
  logic [         31:0]             awaddr;
  logic [          7:0]             awlen;
  logic [          2:0]             awsize;
  logic [          1:0]             awburst;
  logic                             wvalid;
  logic [        127:0]             wdata;
  logic [         15:0]             wstrb;
  logic                             wlast;
  logic                             bready;
  logic                             arvalid;
  logic [          3:0]             arid;
  logic [         31:0]             araddr;
  logic [          7:0]             arlen;
  logic [          2:0]             arsize;
  logic [          1:0]             arburst;
  logic                             rready;

  ak_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i    (sample_i),
      .i_sample_q    (sample_q),
      .o_gain_word   (gain_word),
      .o_gain_strobe (gain_strobe),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (pstrb),
      .i_apb_pprot   (3'b000),
      .o_apb_pready  (pready),
      .o_apb_prdata  (prdata),
      .o_apb_pslverr (pslverr),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (bready),
      .i_axi_bid     (4'd0),
      .i_axi_bresp   (2'd0),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (rready),
      .i_axi_rid     (4'd0),
      .i_axi_rdata   (128'd0),
      .i_axi_rresp   (2'd0),
      .i_axi_rlast   (1'b0),
      .o_irq         (irq)
  );

  // ===========================================================================
  // Capture trace against the bank write stage of ak_mem
  // ===========================================================================

  int traced = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_SPORT; p++) begin
        if (dut.capture_trace.wr[p].valid !== (|dut.u_mem.cap_hit_r[p])) begin
          fail($sformatf("capture trace port %0d out of step with the bank write", p));
        end else if (dut.capture_trace.wr[p].valid) begin
          owner_t chan;
          traced++;
          chan.kind = OWN_CHAN;
          chan.id   = GROUP_W'(dut.capture_trace.wr[p].chan);
          if (dut.capture_trace.wr[p].bank !== dut.u_mem.cap_r[p].bank ||
              dut.capture_trace.wr[p].word !== dut.u_mem.cap_r[p].word ||
              dut.capture_trace.wr[p].data !== dut.u_mem.cap_r[p].data ||
              dut.capture_trace.wr[p].chan !== dut.u_mem.cap_chan_r[p]) begin
            fail($sformatf("capture trace port %0d differs from the bank write", p));
          end
          if (dut.u_mem.o_bank_stat[dut.capture_trace.wr[p].bank].home !== chan) begin
            fail($sformatf("capture trace port %0d writes a bank not bound to its channel", p));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Retire trace and AXI idle values
  // ===========================================================================

  int retired = 0;

  always @(posedge clk) begin
    if (rst_n && dut.retire_trace.valid) begin
      retired++;
      if (dut.retire_trace.ctx !== 0) fail("retire from a context that was not started");
    end
    if (rst_n && (awvalid || wvalid || arvalid || !bready || !rready)) fail("AXI not idle");
  end

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic apb(bit write, logic [19:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err);
    int waited;
    @(posedge clk);
    #0.5;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(posedge clk);
    #0.5;
    penable = 1'b1;
    waited  = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (++waited > 200) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    #0.5;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [19:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    apb(1, addr, data, rdata, err);
    if (err) fail($sformatf("APB write %h: error", addr));
  endtask

  task automatic apb_read(logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb(0, addr, 0, data, err);
    if (err) fail($sformatf("APB read %h: error", addr));
  endtask

  // ===========================================================================
  // Samples on port 0: a counter, so every word is known
  // ===========================================================================

  bit          sampling = 0;
  int unsigned sample_count = 0;

  always @(posedge clk) begin
    #0.5;
    sample_valid = '0;
    if (sampling) begin
      sample_valid[0] = 1'b1;
      sample_i[0]     = ADC_W'(sample_count);
      sample_q[0]     = ADC_W'(~sample_count);
      sample_count++;
    end
  end

  function automatic logic [31:0] sample_word(int unsigned n);
    return {ADC_W'(~n), 4'b0000, ADC_W'(n), 4'b0000};
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic [31:0] prog       [1024];
  int          prog_words;

  initial begin
    string        path;
    logic  [31:0] v;
    logic  [31:0] trig;
    logic  [31:0] wr_index;
    logic  [31:0] base;
    int           n;

    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    sample_valid = '0;
    sample_i     = '0;
    sample_q     = '0;
    rst_n        = 1'b0;

    if (!$value$plusargs("prog=%s", path)) $fatal(1, "no +prog= image");
    foreach (prog[k]) prog[k] = 'x;
    $readmemh(path, prog);
    prog_words = 0;
    while (prog_words < 1024 && !$isunknown(prog[prog_words])) prog_words++;
    if (prog_words == 0) $fatal(1, "empty program image %s", path);

    repeat (5) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    // Program into ITCM and back
    for (int k = 0; k < prog_words; k++) apb_write(20'(4 * k), prog[k]);
    for (int k = 0; k < prog_words; k++) begin
      apb_read(20'(4 * k), v);
      if (v !== prog[k]) fail($sformatf("ITCM word %0d reads %h, wrote %h", k, v, prog[k]));
    end

    // Boot context 0 in group 1
    apb_write(A_CTX0 + 20'h08, 32'h0000_0000);
    apb_write(A_CTX0 + 20'h0C, 32'h0001_2000);
    apb_write(A_CTX0 + 20'h10, 32'd1);
    apb_write(A_CTX0 + 20'h00, 32'd1);

    n = 0;
    do begin
      repeat (20) @(posedge clk);
      apb_read(A_DTCM + 20'h4, v);
      n++;
    end while (v !== 32'h5a17_c0df && n < 100);
    if (v !== 32'h5a17_c0df) fail($sformatf("DTCM word 1 reads %h, program did not run", v));
    apb_read(A_DTCM, v);
    if (v !== 32'h5a17_c0de) fail($sformatf("DTCM word 0 reads %h", v));
    apb_read(A_DTCM + 20'h8, v);
    if (v !== 32'd0) fail($sformatf("mhartid stored as %h", v));
    apb_read(A_CTX0 + 20'h04, v);
    if (v[2:0] !== 3'd2) fail($sformatf("context 0 state %0d, expected RUNNING", v[2:0]));
    if (retired < 8) fail($sformatf("only %0d instructions in the retire trace", retired));

    // Capture on port 0 into bank 2 for group 1, software trigger. The detect
    // arms group 1, so its relative deadline must outlast the test.
    apb_write(A_GRP1 + 20'h00, 32'd1_000_000);
    apb_write(A_CAP0 + 20'h04, {19'd0, 5'd1, 3'd0, 5'b00001});
    apb_write(A_CAP0 + 20'h08, RING_BANK);
    apb_write(A_CAP0 + 20'h0C, PRE);
    apb_write(A_CAP0 + 20'h00, 32'd1);
    repeat (10) @(posedge clk);
    apb_read(A_CAP0 + 20'h2C, v);
    if (v[2:0] !== 3'd2) fail($sformatf("capture state %0d after enable, expected ARMED", v[2:0]));
    sampling = 1'b1;
    repeat (300) @(posedge clk);
    apb_write(A_CAP0 + 20'h14, 32'd1);
    repeat (100) @(posedge clk);
    sampling = 1'b0;
    repeat (10) @(posedge clk);
    apb_read(A_CAP0 + 20'h2C, v);
    if (v[2:0] !== 3'd4)
      fail($sformatf("capture state %0d after trigger, expected TRIGGERED", v[2:0]));
    apb_read(A_CAP0 + 20'h20, trig);
    apb_read(A_CAP0 + 20'h1C, wr_index);
    apb_read(A_CAP0 + 20'h18, base);
    if (wr_index !== sample_count)
      fail($sformatf("write index %0d after %0d samples", wr_index, sample_count));
    if (trig - base !== PRE) fail($sformatf("history %0d samples, expected %0d", trig - base, PRE));

    // Captured words read through the bank window
    for (int unsigned k = base; k < wr_index; k++) begin
      apb_read(A_BANK + 20'(RING_BANK * 4096) + 20'(4 * (k % 1024)), v);
      if (v !== sample_word(k)) begin
        fail($sformatf(
             "bank %0d word %0d reads %h, expected %h", RING_BANK, k % 1024, v, sample_word(k)));
        break;
      end
    end

    if (traced == 0) fail("no capture write in the trace");
    if (errors != 0) $fatal(1, "FAIL top smoke: %0d errors", errors);
    $display("PASS top smoke: %0d instructions retired, %0d samples captured", retired,
             wr_index - base);
    $finish;
  end

endmodule
