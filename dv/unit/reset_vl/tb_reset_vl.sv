// =============================================================================
// tb_reset_vl.sv : top-level reset from any start state
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_vl
  import ak_pkg::*;
;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned APB_WAIT_MAX   = 200;
  localparam int unsigned FIRST_WAIT_MAX = 32;
  localparam int unsigned CYCLE_MAX      = 400_000;

  localparam logic [19:0] ITCM_LAST = 20'h0_3FFC;
  localparam logic [19:0] DTCM_LAST = 20'h1_1FFC;
  localparam logic [19:0] REGS      = 20'h2_0000;
  localparam logic [19:0] BANKS     = 20'h8_0000;
  localparam logic [19:0] UNMAPPED  = 20'h4_0000;

  localparam logic [31:0] ID_VALUE     = 32'h414B_0100;
  localparam logic [31:0] STATUS_QUIET = 32'h0000_0007;
  localparam logic [31:0] SLACK_NONE   = 32'h7FFF_FFFF;
  localparam logic [31:0] RETRY_EVENT  = 32'h0000_8000;

  // Context 0 program: load TIME, store it to DTCM 0x1_0100, load it back
  localparam int unsigned PROGRAM_WORDS = 6;
  localparam logic [31:0] PROGRAM[PROGRAM_WORDS] = '{
      32'h0002_02B7,  // lui  x5, 0x20
      32'h0001_03B7,  // lui  x7, 0x10
      32'h00C2_A303,  // lw   x6, 12(x5)
      32'h1063_A023,  // sw   x6, 256(x7)
      32'h1003_A403,  // lw   x8, 256(x7)
      32'hFF5F_F06F   // jal  x0, -12
  };
  localparam logic [19:0] PROGRAM_STORE = 20'h1_0100;

  // ===========================================================================
  // Design
  // ===========================================================================

  // Every input has a declared start value, so the random start state of the
  // design never reaches the ports
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic        [           19:0]       paddr = '0;
  logic        [           31:0]       pwdata = '0;
  logic        [            3:0]       pstrb = '0;
  logic                                pready;
  logic        [           31:0]       prdata;
  logic                                pslverr;
  logic        [NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                                gain_strobe;
  logic                                irq;

  logic                                awvalid;
  logic                                awready = 1'b0;
  logic        [            3:0]       awid;
  logic        [           31:0]       awaddr;
  logic        [            7:0]       awlen;
  logic        [            2:0]       awsize;
  logic        [            1:0]       awburst;
  logic                                wvalid;
  logic                                wready = 1'b0;
  logic        [          127:0]       wdata;
  logic        [           15:0]       wstrb;
  logic                                wlast;
  logic                                bvalid = 1'b0;
  logic                                bready;
  logic        [            3:0]       bid = '0;
  logic                                arvalid;
  logic                                arready = 1'b0;
  logic        [            3:0]       arid;
  logic        [           31:0]       araddr;
  logic        [            7:0]       arlen;
  logic        [            2:0]       arsize;
  logic        [            1:0]       arburst;
  logic                                rvalid = 1'b0;
  logic                                rready;
  logic        [            3:0]       rid = '0;
  logic        [          127:0]       rdata = '0;
  logic                                rlast = 1'b0;

  always #5 clk = !clk;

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
      .i_apb_pprot   (3'b000),
      .o_apb_pready  (pready),
      .o_apb_prdata  (prdata),
      .o_apb_pslverr (pslverr),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (2'b00),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (2'b00),
      .i_axi_rlast   (rlast),
      .o_irq         (irq)
  );

  // ===========================================================================
  // Checking state
  // ===========================================================================

  // Inputs change 5 ns after each rising edge and outputs are sampled 1 ns
  // before it, so the testbench never races the design
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned edges_out_of_reset = 0;
  bit          irq_allowed = 1'b0;
  bit          gain_allowed = 1'b0;
  string       phase = "start";

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d [%s] %s", cycle, phase, text);
  endfunction

  task automatic drive_edge();
    @(negedge clk);
  endtask

  task automatic sample_point();
    @(negedge clk);
    #4;
  endtask

  // ===========================================================================
  // AXI subordinate
  // ===========================================================================

  // Always ready, answers every burst in order with OKAY. No test here
  // issues DMA, so any burst is also reported by the port monitor.
  int unsigned write_ids[$];
  int unsigned read_ids[$];
  int unsigned read_beats[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      write_ids.delete();
      read_ids.delete();
      read_beats.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      awready <= 1'b1;
      wready  <= 1'b1;
      arready <= 1'b1;
      if (bvalid && bready) bvalid <= 1'b0;
      if (rvalid && rready) rvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) write_ids.push_back(awid);
      if (arvalid && arready) begin
        read_ids.push_back(arid);
        read_beats.push_back(int'(arlen) + 1);
      end
      if (wvalid && wready && wlast && write_ids.size() != 0) begin
        bid    <= 4'(write_ids.pop_front());
        bvalid <= 1'b1;
      end
      if ((!rvalid || rready) && read_ids.size() != 0) begin
        rid    <= 4'(read_ids[0]);
        rdata  <= {4{cycle}};
        rvalid <= 1'b1;
        rlast  <= read_beats[0] == 1;
        if (read_beats[0] == 1) begin
          void'(read_ids.pop_front());
          void'(read_beats.pop_front());
        end else begin
          read_beats[0]--;
        end
      end
    end
  end

  // ===========================================================================
  // Port monitor
  // ===========================================================================

  always begin
    sample_point();
    cycle++;
    if (cycle > CYCLE_MAX) $fatal(1, "cycle watchdog at %0d cycles", cycle);

    // Reset outputs, interface section 3
    if (!rst_n) begin
      if (pready) fail("o_apb_pready high while i_rst_n is low");
      if (awvalid || wvalid || arvalid) fail("AXI valid high while i_rst_n is low");
      if (rready || bready) fail("o_axi_rready or o_axi_bready high while i_rst_n is low");
      if (gain_strobe) fail("o_gain_strobe high while i_rst_n is low");
      if (gain_word !== '0) fail($sformatf("o_gain_word %h while i_rst_n is low", gain_word));
      if (irq) fail("o_irq high while i_rst_n is low");
    end else if (edges_out_of_reset != 0) begin
      // Interface section 2.4: bready high in every cycle out of reset
      if (!bready) fail("o_axi_bready low out of reset");
      if (awvalid || arvalid || wvalid) fail("AXI burst without a DMA job");
      if (!gain_allowed && (gain_strobe || gain_word !== '0)) begin
        fail($sformatf("gain word %h strobe %b without a GAIN write", gain_word, gain_strobe));
      end
      if (!irq_allowed && irq) fail("o_irq high with IRQ_ENABLE clear");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) edges_out_of_reset <= 0;
    else edges_out_of_reset <= edges_out_of_reset + 1;
  end

  // ===========================================================================
  // APB manager
  // ===========================================================================

  // One transfer: setup at the next edge, then access until PREADY. With
  // leave set, reset ends at the setup edge.
  task automatic apb(input bit write, input logic [19:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] read_data, output bit error,
                     input bit leave = 1'b0, input int unsigned wait_max = APB_WAIT_MAX);
    int unsigned waits;
    drive_edge();
    if (leave) rst_n = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strb : 4'h0;
    drive_edge();
    penable = 1'b1;
    waits   = 0;
    forever begin
      #4;
      waits++;
      if (pready) break;
      if (waits >= wait_max) begin
        $fatal(1, "cycle %0d [%s] APB %s 0x%05h: no PREADY in %0d cycles", cycle, phase,
               write ? "write" : "read", addr, waits);
      end
      drive_edge();
    end
    read_data = prdata;
    error     = pslverr;
    drive_edge();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit error;
    apb(1'b1, addr, data, strb, unused, error);
    if (error) fail($sformatf("write 0x%05h: PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error) fail($sformatf("read 0x%05h: PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [19:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask, input string name);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s at 0x%05h reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, addr,
                     data, expected, mask));
    end
  endtask

  // ===========================================================================
  // Checks after reset
  // ===========================================================================

  // First access: presented as the setup phase at the edge at which reset is
  // first sampled high (interface section 3)
  typedef enum int {
    FIRST_ID_READ,
    FIRST_DTCM_WRITE,
    FIRST_BANK_WRITE
  } first_e;

  task automatic leave_reset(input first_e kind);
    logic [31:0] data;
    logic [19:0] addr;
    bit          error;
    bit          write;
    phase = $sformatf("first access %s", kind.name());
    case (kind)
      FIRST_ID_READ:    begin write = 1'b0; addr = REGS; end
      FIRST_DTCM_WRITE: begin write = 1'b1; addr = DTCM_BASE + 20'h0040; end
      default:          begin write = 1'b1; addr = BANKS + 20'h0_3010; end
    endcase
    apb(write, addr, 32'hC0DE_0000 | cycle, 4'hF, data, error, 1'b1, FIRST_WAIT_MAX);
    if (error) fail($sformatf("first access to 0x%05h: PSLVERR", addr));
    if (kind == FIRST_ID_READ && data !== ID_VALUE) begin
      fail($sformatf("first access: ID reads 0x%08h, expected 0x%08h", data, ID_VALUE));
    end
  endtask

  // Reset values of registers.rst sections 2 to 6, ak_dfe.rst section 5 and
  // 8.6, ak_mem.rst section 8. CTX_EVENTS bit 15 (RETRY) is not compared,
  // because registers.rst section 3 has it set most of the time.
  task automatic check_register_reset();
    logic [31:0] first_time;
    logic [31:0] second_time;
    phase = "register reset values";

    expect_read(REGS + 20'h000, ID_VALUE, '1, "ID");
    expect_read(REGS + 20'h004, '0, '1, "CTRL");
    expect_read(REGS + 20'h008, STATUS_QUIET, '1, "STATUS");
    expect_read(REGS + 20'h010, '0, '1, "IRQ_STATUS");
    expect_read(REGS + 20'h014, '0, '1, "IRQ_ENABLE");
    expect_read(REGS + 20'h018, '0, '1, "IRQ_SET");
    expect_read(REGS + 20'h01C, '0, '1, "POST");

    // TIME counts from zero at reset and runs
    apb_read(REGS + 20'h00C, first_time);
    apb_read(REGS + 20'h00C, second_time);
    if (first_time > edges_out_of_reset) begin
      fail($sformatf("TIME 0x%08h after %0d cycles out of reset", first_time,
                     edges_out_of_reset));
    end
    if (second_time <= first_time) fail("TIME does not advance");

    for (int n = 0; n < 8; n++) begin
      logic [19:0] base = REGS + 20'h100 + 20'(n * 'h40);
      expect_read(base + 20'h00, '0, '1, $sformatf("CTX_CTRL(%0d)", n));
      expect_read(base + 20'h04, '0, '1, $sformatf("CTX_STATUS(%0d)", n));
      expect_read(base + 20'h08, '0, '1, $sformatf("CTX_PC(%0d)", n));
      expect_read(base + 20'h0C, '0, '1, $sformatf("CTX_SP(%0d)", n));
      expect_read(base + 20'h10, '0, '1, $sformatf("CTX_GROUP(%0d)", n));
      expect_read(base + 20'h14, '0, '1, $sformatf("CTX_WAKE(%0d)", n));
      expect_read(base + 20'h18, '0, '1, $sformatf("CTX_CYCLES(%0d)", n));
      expect_read(base + 20'h1C, '0, ~RETRY_EVENT, $sformatf("CTX_EVENTS(%0d)", n));
      expect_read(base + 20'h20, '0, '1, $sformatf("CTX_FAULT_CAUSE(%0d)", n));
      expect_read(base + 20'h24, '0, '1, $sformatf("CTX_FAULT_PC(%0d)", n));
      expect_read(base + 20'h28, '0, '1, $sformatf("CTX_FAULT_VALUE(%0d)", n));
      expect_read(base + 20'h2C, '0, '1, $sformatf("CTX_JOBS(%0d)", n));
    end

    for (int k = 0; k < 4; k++) begin
      logic [19:0] base = REGS + 20'h300 + 20'(k * 'h10);
      expect_read(base + 20'h0, '0, '1, $sformatf("BP_PC(%0d)", k));
      expect_read(base + 20'h4, '0, '1, $sformatf("BP_CTRL(%0d)", k));
    end

    for (int g = 0; g < 32; g++) begin
      logic [19:0] base = REGS + 20'h400 + 20'(g * 'h20);
      expect_read(base + 20'h00, '0, '1, $sformatf("GRP_DEADLINE(%0d)", g));
      expect_read(base + 20'h04, '0, '1, $sformatf("GRP_SCHED(%0d)", g));
      expect_read(base + 20'h08, '0, '1, $sformatf("GRP_ABS(%0d)", g));
      expect_read(base + 20'h0C, '0, '1, $sformatf("GRP_STATUS(%0d)", g));
      expect_read(base + 20'h10, '0, '1, $sformatf("GRP_MISSES(%0d)", g));
      expect_read(base + 20'h14, '0, '1, $sformatf("GRP_ABORTS(%0d)", g));
      expect_read(base + 20'h18, SLACK_NONE, '1, $sformatf("GRP_MIN_SLACK(%0d)", g));
      expect_read(base + 20'h1C, '0, '1, $sformatf("GRP_CMD(%0d)", g));
    end

    for (int k = 0; k < 4; k++) begin
      logic [19:0] base = REGS + 20'h800 + 20'(k * 'h10);
      expect_read(base + 20'h0, '0, '1, $sformatf("TMR_CTRL(%0d)", k));
      expect_read(base + 20'h4, '0, '1, $sformatf("TMR_PERIOD(%0d)", k));
      expect_read(base + 20'h8, '0, '1, $sformatf("TMR_COUNT(%0d)", k));
    end

    for (int c = 0; c < 2; c++) begin
      logic [19:0] base = REGS + 20'h900 + 20'(c * 'h40);
      for (int offset = 'h00; offset <= 'h34; offset += 4) begin
        expect_read(base + 20'(offset), '0, '1, $sformatf("capture %0d offset 0x%02h", c, offset));
      end
      for (int offset = 'h0; offset <= 'h8; offset += 4) begin
        expect_read(REGS + 20'h9A0 + 20'(c * 'h10 + offset), '0, '1,
                    $sformatf("AGC %0d offset 0x%0h", c, offset));
      end
    end
    expect_read(REGS + 20'h980, '0, '1, "GAIN");

    for (int b = 0; b < 16; b++) begin
      expect_read(REGS + 20'hA00 + 20'(b * 8), '0, '1, $sformatf("BANK_STAT(%0d)", b));
      expect_read(REGS + 20'hA04 + 20'(b * 8), '0, '1, $sformatf("BANK_CTRL(%0d)", b));
    end

    // DMA range reads zero without error
    expect_read(REGS + 20'hB00, '0, '1, "DMA range 0xB00");
    expect_read(REGS + 20'hBFC, '0, '1, "DMA range 0xBFC");
  endtask

  task automatic check_errors();
    logic [31:0] data;
    bit          error;
    phase = "error responses";
    apb(1'b0, UNMAPPED, '0, '0, data, error);
    if (!error || data !== '0) fail($sformatf("unmapped read: PSLVERR %b data 0x%08h", error, data));
    apb(1'b1, REGS, 32'h1234_5678, 4'hF, data, error);
    if (!error) fail("write to ID: no PSLVERR");
    expect_read(REGS, ID_VALUE, '1, "ID after a refused write");
  endtask

  // ITCM, DTCM and bank windows, each word written whole, then partly, then
  // read back against the merged value
  task automatic check_windows(input int unsigned salt);
    logic [19:0] addresses[$];
    logic [31:0] expected[$];
    logic [31:0] data;
    phase = "windows";

    addresses = '{20'h0_0000, 20'h0_0004, 20'h0_2468, ITCM_LAST,
                  DTCM_BASE, DTCM_BASE + 20'h0ABC, DTCM_LAST};
    for (int b = 0; b < 16; b++) begin
      addresses.push_back(BANKS + 20'(b * 'h1000));
      addresses.push_back(BANKS + 20'(b * 'h1000) + 20'((salt * 37 + b * 101) % 1024 * 4));
      addresses.push_back(BANKS + 20'(b * 'h1000) + 20'h0FFC);
    end

    foreach (addresses[i]) begin
      logic [31:0] whole = {addresses[i][15:0] ^ 16'(salt), 16'(i * 4099 + salt)};
      apb_write(addresses[i], whole);
      expected.push_back(whole);
    end

    foreach (addresses[i]) begin
      logic [3:0]  strobe = 4'(1 + (i + salt) % 14);
      logic [31:0] part = ~expected[i] ^ 32'(salt * 65537);
      apb_write(addresses[i], part, strobe);
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        if (strobe[byte_index]) expected[i][8*byte_index+:8] = part[8*byte_index+:8];
      end
    end

    foreach (addresses[i]) begin
      apb_read(addresses[i], data);
      if (data !== expected[i]) begin
        fail($sformatf("window 0x%05h reads 0x%08h, expected 0x%08h", addresses[i], data,
                       expected[i]));
      end
    end
  endtask

  task automatic check_after_reset(input first_e kind, input int unsigned salt);
    leave_reset(kind);
    check_register_reset();
    check_errors();
    check_windows(salt);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Context 0 runs its loop on the register space and DTCM, a capture
  // channel holds a bank, group 1 is armed, the gain words and o_irq are set
  task automatic start_traffic();
    logic [31:0] data;
    logic [31:0] first;
    phase = "traffic";
    for (int i = 0; i < PROGRAM_WORDS; i++) apb_write(20'(i * 4), PROGRAM[i]);
    apb_write(REGS + 20'h108, 32'h0);
    apb_write(REGS + 20'h100, 32'h1);

    gain_allowed = 1'b1;
    apb_write(REGS + 20'h980, 32'h0A15_2A3F);
    irq_allowed = 1'b1;
    apb_write(REGS + 20'h014, 32'h20);
    apb_write(REGS + 20'h018, 32'h20);
    apb_write(REGS + 20'hA04 + 20'(15 * 8), 32'h100);
    apb_write(REGS + 20'h420, 32'd100_000);
    apb_write(REGS + 20'h43C, 32'h1);
    apb_write(REGS + 20'h800, 32'h0000_0103);
    apb_write(REGS + 20'h804, 32'd50);

    // The loop stores a changing TIME, so two reads differ
    apb_read(PROGRAM_STORE, first);
    apb_read(PROGRAM_STORE, data);
    if (data == first) fail("context 0 does not run its loop");
    expect_read(REGS + 20'h980, 32'h0A15_2A3F, '1, "GAIN before reset");
    if (!irq) fail("o_irq low with SWIRQ set and enabled");
    expect_read(REGS + 20'hA04 + 20'(15 * 8), 32'h100, '1, "BANK_CTRL(15) before reset");
  endtask

  // Reset asserted in the given access cycle of an APB transfer (0 is the
  // setup cycle). The manager is reset with the block, so it drops the
  // transfer.
  task automatic reset_in_transfer(input bit write, input logic [19:0] addr,
                                   input int unsigned access_cycle, input int unsigned length);
    phase = $sformatf("reset in %s 0x%05h cycle %0d", write ? "write" : "read", addr,
                      access_cycle);
    drive_edge();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = 32'h5A5A_A5A5;
    pstrb   = write ? 4'hF : 4'h0;
    for (int i = 0; i < access_cycle; i++) begin
      drive_edge();
      penable = 1'b1;
    end
    drive_edge();
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    irq_allowed  = 1'b0;
    gain_allowed = 1'b0;
    for (int i = 1; i < length; i++) drive_edge();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string start_state;
    if (!$value$plusargs("start=%s", start_state)) start_state = "unnamed";
    $display("tb_reset_vl: start state %s", start_state);

    // Start state as seen at the ports before the first edge
    #1;
    $display("tb_reset_vl: before the first edge AWADDR 0x%08h ARADDR 0x%08h WDATA 0x%h",
             awaddr, araddr, wdata[31:0]);

    // Reset from the start state
    phase = "first reset";
    repeat (4) drive_edge();
    check_after_reset(FIRST_ID_READ, 1);

    // Reset under traffic, three cuts
    start_traffic();
    reset_in_transfer(1'b0, BANKS + 20'h0_5020, 2, 1);
    check_after_reset(FIRST_DTCM_WRITE, 2);

    start_traffic();
    reset_in_transfer(1'b1, DTCM_BASE + 20'h0100, 1, 3);
    check_after_reset(FIRST_BANK_WRITE, 3);

    start_traffic();
    reset_in_transfer(1'b0, REGS + 20'h104, 0, 2);
    check_after_reset(FIRST_ID_READ, 4);

    phase = "end";
    repeat (4) drive_edge();
    if (errors != 0) $fatal(1, "tb_reset_vl: %0d errors", errors);
    $display("tb_reset_vl: PASS, %0d cycles", cycle);
    $finish;
  end

endmodule
