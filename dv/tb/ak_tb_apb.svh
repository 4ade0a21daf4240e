// =============================================================================
// ak_tb_apb.svh : APB4 transfers, program load and context boot
// =============================================================================

typedef class ak_tb_scoreboard;

typedef enum int {
  APB_OKAY,
  APB_SLVERR,
  APB_RESET,
  APB_TIMEOUT
} apb_status_e;

class ak_apb_txn;

  rand bit              write;
  rand bit [ADDR_W-1:0] addr;
  rand bit [31:0]       wdata;
  rand bit [3:0]        strobe;
  rand bit [2:0]        prot;
  rand int unsigned     gap;

  logic [31:0]          rdata;
  apb_status_e          status;
  realtime              start_time;
  int                   wait_cycles;

  constraint c_gap { gap dist {0 := 6, [1:3] := 3, [4:12] := 1}; }
  constraint c_strobe { !write -> strobe == 4'h0; }

  function string text();
    return $sformatf("%s 0x%05h data=0x%08h strb=%b -> %s rdata=0x%08h", write ? "write" : "read",
                     addr, write ? wdata : 32'h0, strobe, status.name(), rdata);
  endfunction

endclass

class ak_apb_driver;

  virtual ak_apb_if vif;
  ak_tb_scoreboard  sb;
  int               timeout;
  int               gap_max;
  int unsigned      transfers;
  int unsigned      errors_seen;

  // Test threads may share the driver, one transfer at a time
  semaphore         bus;

  function new(virtual ak_apb_if vif, int timeout, int gap_max);
    bus          = new(1);
    this.vif     = vif;
    this.timeout = timeout;
    this.gap_max = gap_max;
  endfunction

  // Every driver call falls in the timestep of a rising edge, so the lines
  // change 100 ps after it, as the clocking block's output skew would. They
  // are not driven through the clocking block, because in Verilator a
  // clocking drive made after the scoreboard wait below is lost, which left
  // the next transfer without its setup phase.
  task drive(bit sel, bit enable, bit write, bit [ADDR_W-1:0] addr, bit [31:0] wdata,
             bit [3:0] strobe, bit [2:0] prot);
    vif.psel    <= #100ps sel;
    vif.penable <= #100ps enable;
    vif.pwrite  <= #100ps write;
    vif.paddr   <= #100ps addr;
    vif.pwdata  <= #100ps wdata;
    vif.pstrb   <= #100ps strobe;
    vif.pprot   <= #100ps prot;
  endtask

  task idle();
    drive(1'b0, 1'b0, 1'b0, '0, '0, '0, '0);
  endtask

  // Bus lines settle to idle before the first edge
  function void init();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // ===========================================================================
  // One transfer
  // ===========================================================================

  // The setup phase is sampled at the first edge after txn.gap idle cycles.
  // A transfer that meets a reset is abandoned and reported as APB_RESET.
  task run(ak_apb_txn txn);
    int waited;

    bus.get(1);
    repeat (txn.gap) @(vif.cb);
    drive(1'b1, 1'b0, txn.write, txn.addr, txn.write ? txn.wdata : 32'($urandom), txn.strobe,
          txn.prot);
    @(vif.cb);
    txn.start_time = $realtime;
    if (!vif.cb.rst_n) begin
      txn.status = APB_RESET;
      idle();
      bus.put(1);
      return;
    end
    vif.penable <= #100ps 1'b1;

    waited = 0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        txn.status = APB_RESET;
        break;
      end
      if (vif.cb.pready === 1'b1) begin
        txn.status = vif.cb.pslverr === 1'b0 ? APB_OKAY : APB_SLVERR;
        txn.rdata  = vif.cb.prdata;
        if ($isunknown(vif.cb.pslverr)) begin
          ak_tb_log::error($sformatf("apb: PSLVERR unknown with PREADY: %s", txn.text()));
        end
        break;
      end
      waited++;
      if (waited >= timeout) begin
        txn.status = APB_TIMEOUT;
        ak_tb_log::error($sformatf("apb: no pready after %0d cycles: %s", waited, txn.text()));
        break;
      end
    end
    txn.wait_cycles = waited;
    idle();

    transfers++;
    if (txn.status == APB_SLVERR) errors_seen++;
    if (sb != null) begin
      sb.apb_done(txn);
      wait (sb.held.size() == 0);
    end
    bus.put(1);
  endtask

  // ===========================================================================
  // Word helpers
  // ===========================================================================

  task write(bit [ADDR_W-1:0] addr, bit [31:0] data, output apb_status_e status,
             input bit [3:0] strobe = 4'hf, input int gap = -1);
    ak_apb_txn txn = new();
    txn.write  = 1'b1;
    txn.addr   = addr;
    txn.wdata  = data;
    txn.strobe = strobe;
    txn.prot   = 3'($urandom);
    txn.gap    = gap >= 0 ? gap : (gap_max > 0 ? $urandom_range(gap_max) : 0);
    run(txn);
    status = txn.status;
  endtask

  task read(bit [ADDR_W-1:0] addr, output bit [31:0] data, output apb_status_e status,
            input int gap = -1);
    ak_apb_txn txn = new();
    txn.write  = 1'b0;
    txn.addr   = addr;
    txn.strobe = 4'h0;
    txn.prot   = 3'($urandom);
    txn.gap    = gap >= 0 ? gap : (gap_max > 0 ? $urandom_range(gap_max) : 0);
    run(txn);
    data   = txn.rdata;
    status = txn.status;
  endtask

  // Write that must succeed
  task poke(bit [ADDR_W-1:0] addr, bit [31:0] data);
    apb_status_e status;
    write(addr, data, status);
    if (status != APB_OKAY) begin
      ak_tb_log::error($sformatf("apb: write 0x%05h = 0x%08h ended %s", addr, data, status.name()));
    end
  endtask

  // Read that must succeed
  task peek(bit [ADDR_W-1:0] addr, output bit [31:0] data);
    apb_status_e status;
    read(addr, data, status);
    if (status != APB_OKAY) begin
      ak_tb_log::error($sformatf("apb: read 0x%05h ended %s", addr, status.name()));
    end
  endtask

  // Polls a word until (word & mask) == value
  task poll(bit [ADDR_W-1:0] addr, bit [31:0] mask, bit [31:0] value, int max_reads,
            output bit found);
    bit [31:0] data;
    found = 0;
    for (int n = 0; n < max_reads; n++) begin
      peek(addr, data);
      if ((data & mask) == value) begin
        found = 1;
        return;
      end
      repeat (16) @(vif.cb);
    end
  endtask

  // ===========================================================================
  // Program load and boot
  // ===========================================================================

  task load_words(bit [ADDR_W-1:0] base, bit [31:0] words[$]);
    for (int n = 0; n < words.size(); n++) begin
      poke(base + ADDR_W'(4 * n), words[n]);
    end
  endtask

  // Reads a file of 32-bit hex words, one a line
  static function bit read_hex(string path, ref bit [31:0] words[$]);
    int        fd;
    bit [31:0] value;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%h\n", value) == 1) words.push_back(value);
    $fclose(fd);
    return 1;
  endfunction

  task load_image(string itcm_path, string dtcm_path, output bit ok);
    bit [31:0] words[$];
    ok = read_hex(itcm_path, words) && words.size() > 0;
    if (!ok) begin
      ak_tb_log::error($sformatf("apb: program image %s missing or empty", itcm_path));
      return;
    end
    load_words(ITCM_BASE, words);
    ak_tb_log::info($sformatf("apb: loaded %0d ITCM words from %s", words.size(), itcm_path));
    if (read_hex(dtcm_path, words)) begin
      load_words(DTCM_BASE, words);
      ak_tb_log::info($sformatf("apb: loaded %0d DTCM words from %s", words.size(), dtcm_path));
    end
  endtask

  // Binds a context to its group, sets PC and SP and writes START
  task boot_ctx(int ctx, bit [31:0] pc, bit [31:0] sp, int group);
    poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_GROUP), 32'(group));
    poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_PC), pc);
    poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_SP), sp);
    poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CTRL), ak_tb_regs::CTX_CTRL_START);
    ak_tb_log::info($sformatf("apb: context %0d started at 0x%05h in group %0d", ctx, pc, group));
  endtask

endclass
