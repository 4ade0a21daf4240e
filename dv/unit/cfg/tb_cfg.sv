// =============================================================================
// tb_cfg.sv : ak_cfg unit testbench with window stand-ins
// =============================================================================

module tb_cfg;
  import ak_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  string test_name;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s did not finish in %0d cycles", test_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic        [ ADDR_W-1:0] paddr;
  logic        [       31:0] pwdata;
  logic        [        3:0] pstrb;
  logic                      pready;
  logic        [       31:0] prdata;
  logic                      pslverr;
  bus_req_t                  ctl_req;
  bus_rsp_t                  ctl_rsp;
  bus_req_t                  tcm_req;
  bus_rsp_t                  tcm_rsp;
  scalar_req_t               bank_req;
  scalar_rsp_t               bank_rsp;
  bus_req_t                  sched_req;
  bus_rsp_t                  sched_rsp;
  bus_req_t                  dfe_req;
  bus_rsp_t                  dfe_rsp;
  bus_req_t                  mem_req;
  bus_rsp_t                  mem_rsp;
  logic        [ TIME_W-1:0] time_count;
  logic        [NUM_IRQ-1:0] sched_irq;
  logic                      sched_quiet;
  logic                      dfe_overflow;
  logic                      dma_idle;
  logic                      dma_stop;
  logic        [NUM_CTX-1:0] post_mask;
  bp_cfg_t                   bp;
  logic                      irq;

  ak_cfg dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .i_ctl_reg_req (ctl_req),
      .o_ctl_reg_rsp (ctl_rsp),
      .o_tcm_req     (tcm_req),
      .i_tcm_rsp     (tcm_rsp),
      .o_bank_req    (bank_req),
      .i_bank_rsp    (bank_rsp),
      .o_sched_req   (sched_req),
      .i_sched_rsp   (sched_rsp),
      .o_dfe_req     (dfe_req),
      .i_dfe_rsp     (dfe_rsp),
      .o_mem_req     (mem_req),
      .i_mem_rsp     (mem_rsp),
      .i_time        (time_count),
      .i_sched_irq   (sched_irq),
      .i_sched_quiet (sched_quiet),
      .i_dfe_overflow(dfe_overflow),
      .i_dma_idle    (dma_idle),
      .o_dma_stop    (dma_stop),
      .o_post_mask   (post_mask),
      .o_bp          (bp),
      .o_irq         (irq)
  );

  always @(posedge clk) time_count <= rst_n ? time_count + 1 : '0;

  // ===========================================================================
  // Window stand-ins: word memories with random ready and answer delays
  // ===========================================================================

  // Owners answer an error for offset 0xFC of their range, so that errors can
  // be followed through.
  logic        [31:0] store          [logic [ADDR_W-1:0]];
  int                 seen_sched = 0;
  int                 seen_dfe = 0;
  int                 seen_mem = 0;
  int unsigned        max_delay = 3;

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data,
                                               logic [3:0] strobe);
    logic [31:0] merged = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  // One responder per window, each a small process with its own delays
  task automatic serve_bus(ref bus_req_t req, ref bus_rsp_t rsp, input string name, ref int seen,
                           input logic bad_fc);
    forever begin
      int wait_ready;
      int wait_answer;
      logic [ADDR_W-1:0] addr;
      logic write;
      logic [31:0] wdata;
      logic [3:0] strobe;
      rsp.ready  = 1'b0;
      rsp.rvalid = 1'b0;
      rsp.err    = 1'b0;
      rsp.rdata  = '0;
      @(negedge clk);
      if (!rst_n || !req.valid) continue;
      // A request may only be withdrawn by a reset. The wait gives up at the
      // first edge seen in reset, because the test can release reset at the
      // same edge as this check, which would then see the cleared request.
      wait_ready = $urandom_range(max_delay, 0);
      repeat (wait_ready) begin
        @(negedge clk);
        if (!rst_n) break;
        if (!req.valid) fail($sformatf("%s request withdrawn before ready", name));
      end
      if (!rst_n) continue;
      addr = req.addr;
      write = req.write;
      wdata = req.wdata;
      strobe = req.strobe;
      rsp.ready = 1'b1;
      @(negedge clk);
      rsp.ready = 1'b0;
      seen++;
      wait_answer = $urandom_range(max_delay, 0);
      repeat (wait_answer) begin
        @(negedge clk);
        if (!rst_n) break;
      end
      // the window's owner is reset with ak_cfg and owes no answer after it
      if (!rst_n) continue;
      rsp.rvalid = 1'b1;
      if (bad_fc && addr[7:0] == 8'hFC) begin
        rsp.err = 1'b1;
      end else if (write) begin
        store[addr] = strobe_merge(store.exists(addr) ? store[addr] : 32'h0, wdata, strobe);
      end else begin
        rsp.rdata = store.exists(addr) ? store[addr] : 32'h0;
      end
      @(negedge clk);
    end
  endtask

  task automatic serve_bank();
    forever begin
      logic [ADDR_W-1:0] addr;
      bank_rsp = '0;
      @(negedge clk);
      if (!rst_n || !bank_req.valid) continue;
      repeat ($urandom_range(max_delay, 0)) @(negedge clk);
      if (!bank_req.debug) fail("bank access without the debug flag");
      addr = BANK_BASE + {bank_req.bank, bank_req.word, 2'b00};
      bank_rsp.ready = 1'b1;
      @(negedge clk);
      bank_rsp.ready = 1'b0;
      repeat ($urandom_range(max_delay, 0)) @(negedge clk);
      bank_rsp.rvalid = 1'b1;
      if (bank_req.bank == 4'd15) bank_rsp.deny = 1'b1;
      else if (bank_req.write)
        store[addr] = strobe_merge(
            store.exists(addr) ? store[addr] : 32'h0, bank_req.wdata, bank_req.strobe
        );
      else bank_rsp.rdata = store.exists(addr) ? store[addr] : 32'h0;
      @(negedge clk);
    end
  endtask

  initial
  fork
    serve_bus(sched_req, sched_rsp, "sched", seen_sched, 1'b1);
    serve_bus(dfe_req, dfe_rsp, "dfe", seen_dfe, 1'b1);
    serve_bus(mem_req, mem_rsp, "mem", seen_mem, 1'b1);
    serve_bus(tcm_req, tcm_rsp, "tcm", seen_mem, 1'b0);
    serve_bank();
  join_none

  // ===========================================================================
  // APB manager with protocol checks
  // ===========================================================================

  int apb_waits;

  task automatic apb(input logic write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1;
    if (pready) fail("PREADY in the setup phase");
    @(negedge clk);
    penable   = 1'b1;
    apb_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      apb_waits++;
      if (apb_waits > 200) begin
        fail($sformatf("APB access to 0x%05h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err !== 1'b0) fail($sformatf("APB write 0x%05h: PSLVERR", addr));
  endtask

  task automatic apb_expect(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                            input string what);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, 4'hF, rdata, err);
    if (err !== 1'b0) fail($sformatf("%s: read 0x%05h PSLVERR", what, addr));
    else if (rdata !== value)
      fail($sformatf("%s: read 0x%05h = 0x%08h, expected 0x%08h", what, addr, rdata, value));
  endtask

  task automatic apb_expect_err(input logic write, input logic [ADDR_W-1:0] addr,
                                input logic [3:0] strobe, input string what);
    logic [31:0] rdata;
    logic err;
    apb(write, addr, 32'hA5A5_A5A5, strobe, rdata, err);
    if (err !== 1'b1) fail($sformatf("%s: 0x%05h completed without PSLVERR", what, addr));
    if (rdata !== '0) fail($sformatf("%s: error read returned 0x%08h", what, rdata));
  endtask

  // APB signals held stable through the access phase
  always @(posedge clk) begin
    if (rst_n && psel && penable && !pready) begin
      #1;
      if (!(psel && penable)) fail("access phase ended without PREADY");
    end
  end

  // ===========================================================================
  // Controller window driver
  // ===========================================================================

  typedef struct {
    logic              write;
    logic [ADDR_W-1:0] addr;
    logic [31:0]       wdata;
  } ctl_op_t;

  ctl_op_t ctl_pending[$];

  task automatic ctl_access(input logic write, input logic [ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    ctl_req.valid  = 1'b1;
    ctl_req.write  = write;
    ctl_req.addr   = addr;
    ctl_req.wdata  = wdata;
    ctl_req.strobe = 4'hF;
    do @(posedge clk); while (!ctl_rsp.ready);
    @(negedge clk);
    ctl_req = '0;
    while (!ctl_rsp.rvalid) begin
      @(posedge clk);
      #1;
      if (ctl_rsp.rvalid) break;
      @(negedge clk);
    end
    rdata = ctl_rsp.rdata;
    err   = ctl_rsp.err;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic do_reset(int n = 3);
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    ctl_req      = '0;
    sched_irq    = '0;
    dfe_overflow = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    apb_expect(REG_BASE + 'h000, 32'h414B_0100, "ID");
    if (apb_waits != 3)
      fail($sformatf("local register read took %0d wait states, documented 3", apb_waits));
    apb_expect_err(1'b0, REG_BASE + 'h002, 4'hF, "misaligned");
    if (apb_waits != 1)
      fail($sformatf("decode error took %0d wait states, documented 1", apb_waits));
    apb_expect(REG_BASE + 'h004, 32'h0, "CTRL");
    apb_expect(REG_BASE + 'h008, 32'h7, "STATUS quiet");
    apb_expect(REG_BASE + 'h010, 32'h0, "IRQ_STATUS");
    apb_expect(REG_BASE + 'h014, 32'h0, "IRQ_ENABLE");
    for (int k = 0; k < NUM_BP; k++) begin
      apb_expect(REG_BASE + ADDR_W'('h300 + 16 * k), 32'h0, "BP_PC");
      apb_expect(REG_BASE + ADDR_W'('h304 + 16 * k), 32'h0, "BP_CTRL");
    end
    sched_quiet = 1'b0;
    apb_expect(REG_BASE + 'h008, 32'h2, "STATUS busy");
    dma_idle = 1'b0;
    apb_expect(REG_BASE + 'h008, 32'h0, "STATUS DMA busy");
    sched_quiet = 1'b1;
    dma_idle    = 1'b1;
  endtask

  task automatic test_errors();
    // misaligned, unmapped, read-only and partial-strobe accesses
    apb_expect_err(1'b0, REG_BASE + 'h002, 4'hF, "misaligned register");
    apb_expect_err(1'b1, DTCM_BASE + 'h001, 4'hF, "misaligned DTCM");
    apb_expect_err(1'b0, 20'h0_4000, 4'hF, "past ITCM");
    apb_expect_err(1'b0, 20'h1_2000, 4'hF, "past DTCM");
    apb_expect_err(1'b1, 20'h2_1000, 4'hF, "past registers");
    apb_expect_err(1'b0, 20'h4_0000, 4'hF, "hole");
    apb_expect_err(1'b0, 20'h9_0000, 4'hF, "past banks");
    apb_expect_err(1'b0, REG_BASE + 'hC00, 4'hF, "unmapped register range");
    apb_expect_err(1'b0, REG_BASE + 'h020, 4'hF, "unlisted global offset");
    apb_expect_err(1'b0, REG_BASE + 'h308, 4'hF, "unlisted breakpoint offset");
    apb_expect_err(1'b0, REG_BASE + 'h340, 4'hF, "beyond the breakpoints");
    apb_expect_err(1'b1, REG_BASE + 'h000, 4'hF, "ID is read-only");
    apb_expect_err(1'b1, REG_BASE + 'h008, 4'hF, "STATUS is read-only");
    apb_expect_err(1'b1, REG_BASE + 'h00C, 4'hF, "TIME is read-only");
    apb_expect_err(1'b1, REG_BASE + 'h014, 4'h7, "partial strobe on a register");
    apb_expect_err(1'b1, REG_BASE + 'h108, 4'h1, "partial strobe on a forwarded register");
    apb_expect(REG_BASE + 'h014, 32'h0, "partial write had no effect");
    apb_expect_err(1'b0, REG_BASE + 'h1FC, 4'hF, "error from the scheduler");
    apb_expect_err(1'b1, REG_BASE + 'h9FC, 4'hF, "error from the front end");
    apb_expect_err(1'b0, REG_BASE + 'hAFC, 4'hF, "error from the memory");
    apb_expect_err(1'b0, BANK_BASE + 20'hF010, 4'hF, "bank denied");

    // DMA range: reads zero, writes ignored, no error
    apb_write(REG_BASE + 'hB00, 32'hFFFF_FFFF);
    apb_expect(REG_BASE + 'hB00, 32'h0, "DMA range");
    apb_expect(REG_BASE + 'hBFC, 32'h0, "DMA range end");
  endtask

  task automatic test_windows(int rounds);
    logic [31:0] model[logic [ADDR_W-1:0]];
    int before_sched = seen_sched;
    int before_dfe = seen_dfe;
    int before_mem = seen_mem;
    for (int r = 0; r < rounds; r++) begin
      logic [ADDR_W-1:0] addr;
      logic [31:0] data;
      logic [3:0] strobe;
      logic [31:0] rdata;
      logic err;
      bit full_word = 1'b1;
      case ($urandom_range(
          5, 0
      ))
        0: addr = ADDR_W'($urandom_range(ITCM_BYTES / 4 - 1, 0) * 4);
        1: addr = DTCM_BASE + ADDR_W'($urandom_range(DTCM_BYTES / 4 - 1, 0) * 4);
        2: addr = BANK_BASE + ADDR_W'($urandom_range(15 * 1024 - 1, 0) * 4);
        3: addr = REG_BASE + ADDR_W'('h100 + $urandom_range(126, 0) * 4);
        4: addr = REG_BASE + ADDR_W'('h900 + $urandom_range(62, 0) * 4);
        default: addr = REG_BASE + ADDR_W'('hA00 + $urandom_range(62, 0) * 4);
      endcase
      // offset 0xFC of a forwarded range is the stand-ins' error offset
      if (addr >= REG_BASE && addr < BANK_BASE && addr[7:0] == 8'hFC) addr -= 4;
      data   = $urandom;
      strobe = 4'hF;
      if (addr < REG_BASE || addr >= BANK_BASE) begin
        strobe    = 4'($urandom_range(15, 1));
        full_word = 1'b0;
      end
      if ($urandom_range(1, 0) == 0) begin
        apb(1'b1, addr, data, strobe, rdata, err);
        if (err) fail($sformatf("window write 0x%05h: PSLVERR", addr));
        model[addr] = strobe_merge(model.exists(addr) ? model[addr] : 32'h0, data, strobe);
      end else begin
        apb(1'b0, addr, '0, 4'hF, rdata, err);
        if (err) fail($sformatf("window read 0x%05h: PSLVERR", addr));
        if (rdata !== (model.exists(addr) ? model[addr] : 32'h0)) begin
          fail($sformatf(
               "window read 0x%05h = 0x%08h, expected 0x%08h",
               addr,
               rdata,
               model.exists(
                   addr
               ) ? model[addr] : 32'h0
               ));
        end
      end
      if (!full_word && addr >= REG_BASE && addr < BANK_BASE)
        fail("test generated a partial register write");
    end
    $display("windows: %0d accesses, %0d scheduler, %0d front end, %0d memory and TCM", rounds,
             seen_sched - before_sched, seen_dfe - before_dfe, seen_mem - before_mem);
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    logic err;
    apb_write(REG_BASE + 'h014, 32'h3F);
    if (irq) fail("o_irq with no status");
    @(negedge clk);
    sched_irq = 6'b000101;
    @(negedge clk);
    sched_irq = '0;
    dfe_overflow = 1'b1;
    @(negedge clk);
    dfe_overflow = 1'b0;
    @(negedge clk);
    if (!irq) fail("o_irq low with status and enable set");
    apb_expect(REG_BASE + 'h010, 32'h15, "status from sources");
    apb_write(REG_BASE + 'h018, 32'h20);
    apb_expect(REG_BASE + 'h010, 32'h35, "IRQ_SET");
    apb_write(REG_BASE + 'h014, 32'h02);
    if (irq) fail("o_irq with only disabled bits set");
    apb_write(REG_BASE + 'h014, 32'h3F);
    apb_write(REG_BASE + 'h010, 32'h11);
    apb_expect(REG_BASE + 'h010, 32'h24, "W1C");

    // a source in the cycle of the clearing write keeps its bit
    fork
      apb(1'b1, REG_BASE + 'h010, 32'h3F, 4'hF, rdata, err);
      begin
        // the write takes effect when the engine takes it, two cycles into the access phase
        repeat (2) @(posedge clk);
        for (int n = 0; n < 4; n++) begin
          @(negedge clk);
          sched_irq[1] = 1'b1;
        end
        @(negedge clk);
        sched_irq = '0;
      end
    join
    apb_expect(REG_BASE + 'h010, 32'h02, "set wins over clear");
    apb_write(REG_BASE + 'h010, 32'h3F);
    if (irq) fail("o_irq after clearing everything");
  endtask

  task automatic test_controls();
    bit seen_post = 1'b0;
    apb_write(REG_BASE + 'h004, 32'h1);
    if (!dma_stop) fail("DMA stop not set");
    apb_write(REG_BASE + 'h004, 32'h0);
    if (dma_stop) fail("DMA stop not cleared");
    apb_write(REG_BASE + 'h320, 32'h0000_1234);
    apb_write(REG_BASE + 'h324, 32'h0000_0053);
    if ({bp.enable[2], bp.ctx_match[2]} !== 2'b11 || bp.ctx[2] !== 3'd5 || bp.pc[2] !== 32'h1234)
      fail("breakpoint 2 export");
    apb_expect(REG_BASE + 'h324, 32'h53, "BP_CTRL read back");
    fork
      apb_write(REG_BASE + 'h01C, 32'h0000_00A5);
      begin
        repeat (12) begin
          @(posedge clk);
          if (post_mask === 8'hA5) seen_post = 1'b1;
          else if (post_mask !== '0) fail("POST pulse with a wrong mask");
        end
      end
    join
    if (!seen_post) fail("POST pulse missing");
    apb_expect(REG_BASE + 'h01C, 32'h0, "POST reads zero");
    begin
      logic [31:0] rdata;
      logic err;
      apb(1'b0, REG_BASE + 'h00C, '0, 4'hF, rdata, err);
      if (err || rdata > time_count || time_count - rdata > 8)
        fail($sformatf("TIME 0x%08h at 0x%08h", rdata, time_count));
    end
  endtask

  // Controller and APB on the register space at once, the controller first
  task automatic test_shared(int rounds);
    int ctl_done = 0;
    int apb_done = 0;
    int apb_worst = 0;
    fork
      for (int r = 0; r < rounds; r++) begin
        logic [31:0] rdata;
        logic err;
        logic [ADDR_W-1:0] addr = REG_BASE + ADDR_W'('h100 + 4 * (r % 32));
        ctl_access(1'b1, addr, 32'hC000_0000 + 32'(r), rdata, err);
        if (err) fail("controller write error");
        ctl_access(1'b0, addr, '0, rdata, err);
        if (err !== 1'b0 || rdata !== 32'hC000_0000 + 32'(r))
          fail($sformatf("controller read back 0x%08h", rdata));
        ctl_access(1'b0, REG_BASE + 'h000, '0, rdata, err);
        if (err !== 1'b0 || rdata !== 32'h414B_0100) fail("controller reads ID");
        ctl_access(1'b0, REG_BASE + 'hC00, '0, rdata, err);
        if (!err) fail("controller unmapped access without error");
        ctl_done++;
      end
      for (int r = 0; r < rounds; r++) begin
        logic [ADDR_W-1:0] addr = REG_BASE + ADDR_W'('h200 + 4 * (r % 32));
        logic [31:0] rdata;
        logic err;
        apb(1'b1, addr, 32'hA000_0000 + 32'(r), 4'hF, rdata, err);
        if (apb_waits > apb_worst) apb_worst = apb_waits;
        apb(1'b0, addr, '0, 4'hF, rdata, err);
        if (err !== 1'b0 || rdata !== 32'hA000_0000 + 32'(r)) fail($sformatf("APB read back 0x%08h", rdata));
        apb_done++;
      end
    join
    $display("shared: %0d controller and %0d APB rounds, longest APB wait %0d cycles", ctl_done,
             apb_done, apb_worst);

    // a controller that keeps a request up every cycle still lets APB through
    apb_worst = 0;
    fork
      begin
        int taken = 0;
        ctl_req.valid  = 1'b1;
        ctl_req.write  = 1'b0;
        ctl_req.addr   = REG_BASE + 'h000;
        ctl_req.strobe = 4'hF;
        while (taken < rounds) begin
          @(posedge clk);
          if (ctl_rsp.ready) taken++;
        end
        @(negedge clk);
        ctl_req = '0;
      end
      for (int r = 0; r < rounds / 10; r++) begin
        logic [31:0] rdata;
        logic err;
        apb(1'b0, REG_BASE + 'h004, '0, 4'hF, rdata, err);
        if (err) fail("APB error beside a busy controller");
        if (apb_waits > apb_worst) apb_worst = apb_waits;
      end
    join
    if (apb_worst > 8) fail($sformatf("APB waited %0d cycles beside a busy controller", apb_worst));
    $display("shared: busy controller, longest APB wait %0d cycles", apb_worst);
  endtask

  // Reset in mid-transfer, no transfer taken in reset, access in the first cycle after
  task automatic test_reset();
    logic [31:0] rdata;
    logic err;
    max_delay = 6;
    apb_write(REG_BASE + 'h014, 32'h3F);
    apb_write(REG_BASE + 'h320, 32'h55);
    fork
      begin
        psel   = 1'b1;
        pwrite = 1'b1;
        paddr  = REG_BASE + 'h104;
        pwdata = 32'h1;
        pstrb  = 4'hF;
        @(negedge clk);
        penable = 1'b1;
      end
      begin
        ctl_req.valid  = 1'b1;
        ctl_req.write  = 1'b0;
        ctl_req.addr   = REG_BASE + 'h100;
        ctl_req.strobe = 4'hF;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    // the manager keeps the access phase up through reset
    repeat (4) begin
      @(posedge clk);
      #1;
      if (pready) fail("PREADY in reset");
      if (ctl_rsp.ready) fail("controller window ready in reset");
      if (irq) fail("o_irq in reset");
      if (sched_req.valid || tcm_req.valid || bank_req.valid) fail("window request in reset");
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    ctl_req = '0;
    rst_n   = 1'b1;
    // first cycle after reset: a new transfer starts at once
    apb(1'b0, REG_BASE + 'h320, '0, 4'hF, rdata, err);
    if (err !== 1'b0 || rdata !== 32'h0)
      fail($sformatf("first access after reset: err %0d data 0x%08h", err, rdata));
    apb_expect(REG_BASE + 'h014, 32'h0, "enable cleared by reset");
    max_delay = 3;
  endtask

  // Reset that falls just after the edge at which PREADY rose
  task automatic test_reset_edge();
    apb_write(REG_BASE + 'h014, 32'h3F);
    apb_write(REG_BASE + 'h018, 32'h20);
    if (!irq) fail("o_irq low before the reset");
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_BASE + 'h000;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      #1;
    end while (!pready);
    rst_n = 1'b0;
    #1;
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0)
      fail("PREADY, PSLVERR or PRDATA up in the cycle reset is sampled");
    if (irq) fail("o_irq high in the cycle reset is sampled");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset of one cycle in mid-traffic, driven just after the rising edge as a
  // reset flop drives it, then at the falling edge
  task automatic test_reset_one();
    logic [31:0] rdata;
    logic err;
    for (int pass = 0; pass < 2; pass++) begin
      apb_write(REG_BASE + 'h014, 32'h3F);
      apb_write(REG_BASE + 'h320, 32'h55);
      sched_irq     = '1;
      psel          = 1'b1;
      pwrite        = 1'b0;
      paddr         = REG_BASE + 'h100;
      pstrb         = 4'hF;
      ctl_req.valid = 1'b1;
      ctl_req.write = 1'b0;
      ctl_req.addr  = REG_BASE + 'h008;
      @(negedge clk);
      penable = 1'b1;
      if (pass == 0) begin
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        #1;
        if (pready) fail("PREADY in the cycle reset is sampled");
        @(negedge clk);
      end else begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      psel      = 1'b0;
      penable   = 1'b0;
      ctl_req   = '0;
      sched_irq = '0;

      // First cycle after the reset
      apb(1'b0, REG_BASE + 'h320, '0, 4'hF, rdata, err);
      if (err !== 1'b0 || rdata !== 32'h0)
        fail($sformatf("first access after a one-cycle reset: err %0d data 0x%08h", err, rdata));
      apb_expect(REG_BASE + 'h014, 32'h0, "enable cleared by a one-cycle reset");
      apb_expect(REG_BASE + 'h010, 32'h0, "IRQ_STATUS cleared by a one-cycle reset");
      if (irq) fail("o_irq after a one-cycle reset");
    end
  endtask

  // Access phase in the very first cycle after reset
  task automatic test_first_cycle();
    logic [31:0] rdata;
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_BASE + 'h000;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (pready) fail("PREADY in the setup phase after reset");
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr !== 1'b0 || rdata !== 32'h414B_0100) fail($sformatf("first-cycle access read 0x%08h", rdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    sched_quiet = 1'b1;
    dma_idle    = 1'b1;
    do_reset();
    case (test_name)
      "errors":  test_errors();
      "windows": test_windows(rounds);
      "irq": begin
        test_irq();
        test_controls();
      end
      "shared":  test_shared(rounds / 3);
      "reset_one": test_reset_one();
      "reset": begin
        test_reset();
        test_reset_edge();
        test_first_cycle();
      end
      default: begin
        test_reset_values();
        test_errors();
        test_windows(rounds);
        test_irq();
        test_controls();
        test_shared(rounds / 3);
        test_reset();
        test_reset_edge();
        test_first_cycle();
      end
    endcase
    if (errors != 0) $error("tb_cfg %s: %0d errors", test_name, errors);
    else $display("tb_cfg %s: PASS in %0d cycles", test_name, cycle);
    $finish;
  end

endmodule
