// =============================================================================
// ak_model_cap_tb.sv : front-end capture into banks against the model
// =============================================================================

module ak_model_cap_tb;

  import ak_pkg::*;

  `include "ak_model_dpi.svh"

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RING_BANK0 = 4;
  localparam int unsigned RING_BANK1 = 5;
  localparam int unsigned PACKET_GROUP = 6;
  localparam int unsigned DET_BANK0 = 6;
  localparam int unsigned DET_BANK1 = 7;
  localparam int unsigned DET_GROUP = 7;
  localparam logic [19:0] CHAN0 = 20'h2_0900;
  localparam logic [19:0] CHAN1 = 20'h2_0940;
  localparam logic [19:0] GAIN = 20'h2_0980;
  localparam logic [19:0] AGC1 = 20'h2_09b0;

  // channel register offsets
  localparam logic [19:0] CAP_CTRL = 20'h00;
  localparam logic [19:0] CAP_CFG = 20'h04;
  localparam logic [19:0] CAP_BANKS = 20'h08;
  localparam logic [19:0] CAP_PRE = 20'h0c;
  localparam logic [19:0] CAP_WMARK = 20'h10;
  localparam logic [19:0] CAP_TRIG = 20'h14;
  localparam logic [19:0] CAP_REL = 20'h18;
  localparam logic [19:0] CAP_WRIDX = 20'h1c;
  localparam logic [19:0] CAP_TRIGIDX = 20'h20;
  localparam logic [19:0] CAP_FILL = 20'h24;
  localparam logic [19:0] CAP_DROP = 20'h28;
  localparam logic [19:0] CAP_STAT = 20'h2c;
  localparam logic [19:0] DET_CFG = 20'h30;
  localparam logic [19:0] DET_THR = 20'h34;
  localparam logic [19:0] DET_NF = 20'h38;
  localparam logic [19:0] DET_STAT = 20'h3c;

  // ===========================================================================
  // Design: front end and banks
  // ===========================================================================

  logic                                    clk;
  logic                                    rst_n;
  logic        [NUM_SPORT-1:0]             sample_valid;
  logic        [NUM_SPORT-1:0][ ADC_W-1:0] sample_i;
  logic        [NUM_SPORT-1:0][ ADC_W-1:0] sample_q;
  cap_wr_t     [NUM_SPORT-1:0]             cap_wr;
  logic        [NUM_SPORT-1:0]             cap_chan;
  cap_own_t    [ NUM_CHAN-1:0]             cap_own;
  bank_stat_t  [ NUM_BANK-1:0]             bank_stat;
  bus_req_t                                reg_req;
  bus_rsp_t                                reg_rsp;
  scalar_req_t                             dbg_req;

  // Partly used: DETECT0 of the posts, data and handshake of the responses
  /* verilator lint_off UNUSEDSIGNAL */
  ev_post_t    [          3:0]             dfe_ev;
  scalar_rsp_t                             dbg_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs this test does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                                    gain_strobe;
  logic                                    overflow;
  strm_rsp_t   [ NUM_PORT-1:0]             strm_rsp;
  ev_post_t    [ NUM_BANK-1:0]             mem_ev;
  logic                                    kill_ack;
  logic        [ NUM_CHAN-1:0]             chan_home;
  scalar_rsp_t                             ctl_rsp;
  bus_rsp_t                                mem_reg_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ak_dfe u_dfe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i    (sample_i),
      .i_sample_q    (sample_q),
      .o_gain_word   (gain_word),
      .o_gain_strobe (gain_strobe),
      .o_cap_wr      (cap_wr),
      .o_cap_chan    (cap_chan),
      .o_cap_own     (cap_own),
      .i_bank_stat   (bank_stat),
      .i_chan_home   (chan_home),
      .o_ev_post     (dfe_ev),
      .i_kill        ('0),
      .i_rearm_valid (1'b0),
      .i_rearm_groups('0),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_overflow    (overflow)
  );

  ak_mem u_mem (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_strm_req      ('0),
      .o_strm_rsp      (strm_rsp),
      .i_strm_ctl      ('0),
      .i_dma_wr_bank   ('0),
      .i_job_valid     ('0),
      .i_job_ready     ('0),
      .i_job           ('0),
      .i_own_op        ('0),
      .o_bank_stat     (bank_stat),
      .o_ev_post       (mem_ev),
      .i_kill          ('0),
      .o_kill_ack      (kill_ack),
      .i_cap_wr        (cap_wr),
      .i_cap_chan      (cap_chan),
      .i_cap_own       (cap_own),
      .o_chan_home     (chan_home),
      .i_ctl_scalar_req('0),
      .o_ctl_scalar_rsp(ctl_rsp),
      .i_dbg_scalar_req(dbg_req),
      .o_dbg_scalar_rsp(dbg_rsp),
      .i_reg_req       ('0),
      .o_reg_rsp       (mem_reg_rsp)
  );

  // ===========================================================================
  // Watchdog, time and checks
  // ===========================================================================

  int unsigned cycle;
  int          errors = 0;
  int          detects;
  int unsigned detect_edge;

  // DETECT is on the port in the cycle after the edge that posts it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "ak_model_cap_tb: watchdog at cycle %0d", cycle);
    if (!rst_n) detects <= 0;
    else if (dfe_ev[EV_DETECT0].valid) detects <= detects + 1;
    if (rst_n && dfe_ev[EV_DETECT0].valid) detect_edge <= cycle - 1;
  end

  // Bank owners as ak_mem shows them, told to the model with the edge that
  // set them. Reported at the falling edge, so the model knows them before
  // it handles the sample of the next rising edge.
  int seen_owner[NUM_BANK];

  always @(negedge clk) begin
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      if (!rst_n) begin
        seen_owner[bank] = -1;
      end else if (int'(bank_stat[bank].owner) != seen_owner[bank]) begin
        seen_owner[bank] = int'(bank_stat[bank].owner);
        ak_model_owner_seen(bank, seen_owner[bank], cycle - 1);
      end
    end
  end

  task automatic fail(input string text);
    $error("ak_model_cap_tb: %s", text);
    errors++;
  endtask

  // ===========================================================================
  // Register and bank access
  // ===========================================================================

  // The model is told the time of every call: a register write at the edge
  // that takes it, a sample at the edge that presents it. Read right after
  // an edge, cycle still holds that edge's number.
  int unsigned taken_edge;

  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    reg_req        <= '0;
    reg_req.valid  <= 1'b1;
    reg_req.write  <= write;
    reg_req.addr   <= addr;
    reg_req.strobe <= 4'hf;
    reg_req.wdata  <= wdata;
    @(posedge clk);
    while (!reg_rsp.ready) @(posedge clk);
    taken_edge = cycle;
    reg_req.valid <= 1'b0;
    while (!reg_rsp.rvalid) @(posedge clk);
    rdata = reg_rsp.rdata;
    if (reg_rsp.err) fail($sformatf("register %05h answered an error", addr));
  endtask

  task automatic reg_write_at(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused);
    ak_model_set_time(taken_edge);
    void'(ak_model_apb_write(32'(addr), data, 32'hf));
  endtask

  task automatic reg_write(input logic [19:0] offset, input logic [31:0] data);
    reg_write_at(CHAN0 + offset, data);
  endtask

  // Compares a register with the model once the channel is quiet
  task automatic reg_check_at(input logic [19:0] addr, input string name);
    logic [31:0] seen;
    int unsigned expected;
    reg_access(1'b0, addr, '0, seen);
    ak_model_set_time(taken_edge);
    void'(ak_model_apb_read(32'(addr), expected));
    if (seen != expected) fail($sformatf("%s reads %08h, model %08h", name, seen, expected));
  endtask

  task automatic reg_check(input logic [19:0] offset, input string name);
    reg_check_at(CHAN0 + offset, name);
  endtask

  task automatic bank_check(input logic [3:0] bank);
    int mismatches = 0;
    for (int word = 0; word < BANK_WORDS; word++) begin
      dbg_req       <= '0;
      dbg_req.valid <= 1'b1;
      dbg_req.bank  <= bank;
      dbg_req.word  <= WORD_AW'(word);
      dbg_req.debug <= 1'b1;
      @(posedge clk);
      while (!dbg_rsp.ready) @(posedge clk);
      dbg_req.valid <= 1'b0;
      while (!dbg_rsp.rvalid) @(posedge clk);
      if (dbg_rsp.rdata != ak_model_read_word(
              32'h8_0000 + 32'(bank) * 32'h1000 + 32'(word) * 4
          )) begin
        if (mismatches < 5) begin
          fail($sformatf(
               "bank %0d word %0d holds %08h, model %08h",
               bank,
               word,
               dbg_rsp.rdata,
               ak_model_read_word(
                   32'h8_0000 + 32'(bank) * 32'h1000 + 32'(word) * 4
               )
               ));
        end
        mismatches++;
      end
    end
    if (mismatches > 5) fail($sformatf("bank %0d: %0d words differ in all", bank, mismatches));
  endtask

  // ===========================================================================
  // Samples
  // ===========================================================================

  // The ports of a mask strobe together with gaps. With a period the values
  // repeat, which the delayed autocorrelation sees as a preamble.
  int preamble_i[64];
  int preamble_q[64];

  task automatic samples_on(input logic [NUM_SPORT-1:0] mask, input int count, input int gap_pct,
                            input int amplitude, input int period);
    int i_value  [NUM_SPORT];
    int q_value  [NUM_SPORT];
    int sent = 0;
    while (sent < count) begin
      if ($urandom_range(0, 99) < gap_pct) begin
        sample_valid <= '0;
      end else begin
        for (int p = 0; p < NUM_SPORT; p++) begin
          if (period > 0) begin
            i_value[p] = preamble_i[sent%period] + int'($urandom_range(0, 40)) - 20;
            q_value[p] = preamble_q[sent%period] + int'($urandom_range(0, 40)) - 20;
          end else begin
            i_value[p] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
            q_value[p] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
          end
          i_value[p] = i_value[p] & 32'hfff;
          q_value[p] = q_value[p] & 32'hfff;
          sample_i[p] <= ADC_W'(i_value[p]);
          sample_q[p] <= ADC_W'(q_value[p]);
        end
        sample_valid <= mask;
        ak_model_set_time(cycle + 1);
        ak_model_sample_cycle(int'(mask), i_value, q_value);
        sent++;
      end
      @(posedge clk);
    end
    // the detector needs about ten edges to finish its last sample
    sample_valid <= '0;
    repeat (16) @(posedge clk);
  endtask

  task automatic samples(input int count, input int gap_pct);
    samples_on(5'b00011, count, gap_pct, 2047, 0);
  endtask

  task automatic check_counts(input string where);
    reg_check(CAP_WRIDX, {where, " CAP_WRIDX"});
    reg_check(CAP_FILL, {where, " CAP_FILL"});
    reg_check(CAP_DROP, {where, " CAP_DROP"});
    reg_check(CAP_REL, {where, " CAP_REL"});
  endtask

  // ===========================================================================
  // Owner-change windows
  // ===========================================================================

  // Samples on ports 0 and 1 with one register write taken at the edge of
  // step `write_at`, so samples meet the owner changes that the write starts
  task automatic stream_with_write(input int steps, input int gap_pct, input int write_at,
                                   input logic [19:0] addr, input logic [31:0] data);
    int i_value[NUM_SPORT];
    int q_value[NUM_SPORT];
    logic [NUM_SPORT-1:0] mask;
    for (int n = 0; n < steps; n++) begin
      mask = ($urandom_range(0, 99) < gap_pct) ? 5'b00000 : 5'b00011;
      for (int p = 0; p < NUM_SPORT; p++) begin
        i_value[p] = int'($urandom_range(0, 4095));
        q_value[p] = int'($urandom_range(0, 4095));
        sample_i[p] <= ADC_W'(i_value[p]);
        sample_q[p] <= ADC_W'(q_value[p]);
      end
      sample_valid <= mask;
      reg_req <= '0;
      ak_model_set_time(cycle + 1);
      if (n == write_at) begin
        reg_req.valid  <= 1'b1;
        reg_req.write  <= 1'b1;
        reg_req.addr   <= addr;
        reg_req.strobe <= 4'hf;
        reg_req.wdata  <= data;
        void'(ak_model_apb_write(32'(addr), data, 32'hf));
      end
      if (mask != '0) ak_model_sample_cycle(int'(mask), i_value, q_value);
      @(posedge clk);
      if (n == write_at && !reg_rsp.ready) fail($sformatf("register %05h not taken at its edge", addr));
    end
    reg_req      <= '0;
    sample_valid <= '0;
    repeat (16) @(posedge clk);
  endtask

  // Channel 0 enabled and triggered while samples arrive, at full rate and
  // with gaps. Every round uses two fresh ring banks, because the packet
  // group keeps the last round's ring.
  task automatic window_rounds();
    for (int round = 0; round < 3; round++) begin
      string where = $sformatf("round %0d", round);
      logic [3:0] bank0 = 4'(2 * round + 2);
      logic [3:0] bank1 = 4'(2 * round + 3);
      reg_write(CAP_CTRL, 0);
      reg_write(CAP_CFG, 32'(PACKET_GROUP) << 8 | 32'h3);
      reg_write(CAP_BANKS, 32'(bank1) << 4 | 32'(bank0));
      reg_write(CAP_PRE, 24);
      stream_with_write(48, 30 * round, 6, CHAN0 + CAP_CTRL, 1);
      reg_check(CAP_STAT, {where, " enabled CAP_STAT"});
      check_counts({where, " enabled"});
      stream_with_write(48, 30 * round, 6, CHAN0 + CAP_TRIG, 1);
      reg_check(CAP_STAT, {where, " triggered CAP_STAT"});
      reg_check(CAP_TRIGIDX, {where, " CAP_TRIGIDX"});
      check_counts({where, " triggered"});
      if (detect_edge != ak_model_detect_edge(0)) begin
        fail($sformatf("%s: DETECT0 posted at edge %0d, model %0d", where, detect_edge, ak_model_detect_edge(0)));
      end
      bank_check(bank0);
      bank_check(bank1);
    end
    if (detects != 3) fail($sformatf("%0d DETECT0 posts, expected 3", detects));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] status;
    /* verilator lint_on UNUSEDSIGNAL */
    int          polls;
    rst_n        = 1'b0;
    cycle        = 0;
    sample_valid = '0;
    sample_i     = '0;
    sample_q     = '0;
    reg_req      = '0;
    dbg_req      = '0;
    ak_model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("window")) begin
      window_rounds();
      $display("ak_model_cap_tb: %0d errors", errors);
      if (errors == 0) $display("ak_model_cap_tb: PASS");
      else $fatal(1, "ak_model_cap_tb: FAIL");
      $finish;
    end

    // channel 0 on ports 0 and 1, packet group 6, 100 samples of history
    reg_write(CAP_CFG, 32'(PACKET_GROUP) << 8 | 32'h3);
    reg_write(CAP_BANKS, 32'(RING_BANK1) << 4 | 32'(RING_BANK0));
    reg_write(CAP_PRE, 100);
    reg_write(CAP_WMARK, 600);
    reg_write(CAP_CTRL, 1);
    polls = 0;
    do begin
      reg_access(1'b0, CHAN0 + CAP_STAT, '0, status);
      polls++;
    end while (status[2:0] != 3'd2 && polls < 100);
    if (status[2:0] != 3'd2) fail("channel never reached ARMED");

    // ring overwrite before the trigger
    samples(1500, 20);
    check_counts("armed");

    // trigger, then fill the ring until it drops
    reg_write(CAP_TRIG, 1);
    repeat (8) @(posedge clk);
    samples(400, 30);
    reg_check(CAP_TRIGIDX, "CAP_TRIGIDX");
    check_counts("triggered");
    samples(900, 0);
    check_counts("full");

    // release part of the ring and capture again
    reg_write(CAP_REL, 32'((1500 - 100 + 300) & 16'hffff));
    repeat (8) @(posedge clk);
    samples(500, 10);
    check_counts("released");

    bank_check(4'(RING_BANK0));
    bank_check(4'(RING_BANK1));
    if (detects != 1) fail($sformatf("%0d DETECT0 posts, expected 1", detects));

    // channel 1: detector on port 2 and AGC on gain word 2 over noise, then
    // a preamble of period 16 that must fire the detector
    for (int k = 0; k < 64; k++) begin
      preamble_i[k] = int'($urandom_range(0, 2400)) - 1200;
      preamble_q[k] = int'($urandom_range(0, 2400)) - 1200;
    end
    reg_write_at(GAIN, 32'h0020_0000);
    reg_write_at(CHAN1 + CAP_CFG, 32'(DET_GROUP) << 8 | 32'h0c);
    reg_write_at(CHAN1 + CAP_BANKS, 32'(DET_BANK1) << 12 | 32'(DET_BANK0) << 8);
    reg_write_at(CHAN1 + CAP_PRE, 200);
    reg_write_at(CHAN1 + DET_CFG, 32'h0710_1012);
    reg_write_at(CHAN1 + DET_THR, 32'h0440_80a0);
    reg_write_at(AGC1 + 20'h4, 20_000_000);
    reg_write_at(AGC1 + 20'h8, 900_000);
    reg_write_at(AGC1, 32'h0014_0241);
    reg_write_at(CHAN1 + CAP_CTRL, 1);
    polls = 0;
    do begin
      reg_access(1'b0, CHAN1 + CAP_STAT, '0, status);
      polls++;
    end while (status[2:0] != 3'd2 && polls < 100);
    if (status[2:0] != 3'd2) fail("channel 1 never reached ARMED");
    samples_on(5'b01100, 700, 10, 300, 0);
    reg_check_at(CHAN1 + DET_NF, "noise DET_NF");
    reg_check_at(CHAN1 + DET_STAT, "noise DET_STAT");
    reg_check_at(GAIN, "noise GAIN");
    samples_on(5'b01100, 300, 10, 0, 16);
    samples_on(5'b01100, 300, 10, 300, 0);
    reg_check_at(CHAN1 + DET_NF, "packet DET_NF");
    reg_check_at(CHAN1 + DET_STAT, "packet DET_STAT");
    reg_check_at(CHAN1 + CAP_STAT, "packet CAP_STAT");
    reg_check_at(CHAN1 + CAP_TRIGIDX, "packet CAP_TRIGIDX");
    reg_check_at(CHAN1 + CAP_WRIDX, "packet CAP_WRIDX");
    reg_check_at(CHAN1 + CAP_FILL, "packet CAP_FILL");
    reg_check_at(CHAN1 + CAP_REL, "packet CAP_REL");
    reg_check_at(GAIN, "packet GAIN");
    reg_access(1'b0, CHAN1 + DET_STAT, '0, status);
    if (status[31:16] != 16'd1)
      fail($sformatf("detector fired %0d times, expected once", status[31:16]));
    reg_access(1'b0, GAIN, '0, status);
    if (status[21:16] == 6'h20) fail("the AGC never moved gain word 2");
    $display("ak_model_cap_tb: detector fired, gain word 2 ends at %0d", status[21:16]);
    bank_check(4'(DET_BANK0));
    bank_check(4'(DET_BANK1));

    $display("ak_model_cap_tb: %0d errors", errors);
    if (errors == 0) $display("ak_model_cap_tb: PASS");
    else $fatal(1, "ak_model_cap_tb: FAIL");
    $finish;
  end

endmodule
