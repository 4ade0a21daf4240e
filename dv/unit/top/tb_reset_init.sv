// =============================================================================
// tb_reset_init.sv : APB answers after reset from any start state
// =============================================================================

module tb_reset_init
  import ak_pkg::*;
;

  // ===========================================================================
  // Design
  // ===========================================================================

  // The APB inputs start from the same state as the design and are driven
  // idle only when reset ends
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic        [                  19:0] paddr;
  logic        [                  31:0] pwdata;
  logic        [                   3:0] pstrb;
  logic                                 pready;
  logic        [                  31:0] prdata;
  logic                                 pslverr;
  logic        [NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                                 gain_strobe;
  logic                                 awvalid;
  logic        [                   3:0] awid;
  logic        [                  31:0] awaddr;
  logic        [                   7:0] awlen;
  logic        [                   2:0] awsize;
  logic        [                   1:0] awburst;
  logic                                 wvalid;
  logic        [                 127:0] wdata;
  logic        [                  15:0] wstrb;
  logic                                 wlast;
  logic                                 bready;
  logic                                 arvalid;
  logic        [                   3:0] arid;
  logic        [                  31:0] araddr;
  logic        [                   7:0] arlen;
  logic        [                   2:0] arsize;
  logic        [                   1:0] arburst;
  logic                                 rready;
  logic                                 irq;

  always #1 clk = !clk;

  ak_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid('0),
      .i_sample_i    ('0),
      .i_sample_q    ('0),
      .o_gain_word   (gain_word),
      .o_gain_strobe (gain_strobe),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (pstrb),
      .i_apb_pprot   (3'd0),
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
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (rready),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .o_irq         (irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  int errors = 0;

  // One APB access in the first cycle after reset and on each listed
  // address, each answered within 100 cycles
  task automatic access(input bit write, input logic [19:0] addr, input logic [31:0] data);
    int waited;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 100);
    if (!pready) begin
      $display("ERROR: APB %s %05h not answered in 100 cycles", write ? "write" : "read", addr);
      errors++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    string start;
    if (!$value$plusargs("start=%s", start)) start = "given";
    #0.5 $display("start state: APB state %0d, first PC word %08h", u_dut.u_cfg.apb_state_r,
                  u_dut.u_sched.pc_r[0]);
    repeat (8) @(posedge clk);
    if (pready || awvalid || wvalid || arvalid || gain_strobe || irq) begin
      $display("ERROR: a handshake or interrupt output is high during reset");
      errors++;
    end
    rst_n   <= 1'b1;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    access(1'b0, REG_BASE + 20'h000, '0);
    access(1'b1, DTCM_BASE + 20'h010, 32'h1234_5678);
    access(1'b0, DTCM_BASE + 20'h010, '0);
    if (prdata !== 32'h1234_5678) begin
      $display("ERROR: DTCM word reads %08h after the write", prdata);
      errors++;
    end
    access(1'b0, REG_BASE + 20'h104, '0);
    access(1'b0, REG_BASE + 20'h40C, '0);
    access(1'b0, REG_BASE + 20'h900, '0);
    access(1'b0, BANK_BASE + 20'h010, '0);
    if (errors != 0) $fatal(1, "FAIL reset_init (%s start): %0d errors", start, errors);
    $display("PASS reset_init (%s start)", start);
    $finish;
  end

endmodule
