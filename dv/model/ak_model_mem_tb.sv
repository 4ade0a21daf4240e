// =============================================================================
// ak_model_mem_tb.sv : bank read streams against the model sequences
// =============================================================================

module ak_model_mem_tb;

  import ak_pkg::*;

  `include "ak_model_dpi.svh"

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STREAM_CYCLES = 20_000;
  localparam int unsigned TEST_BANKS = 4;
  localparam int unsigned TEST_GROUP = 1;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  strm_req_t   [ NUM_PORT-1:0] strm_req;
  strm_ctl_t   [ NUM_PORT-1:0] strm_ctl;
  logic        [ NUM_UNIT-1:0] job_valid;
  job_t                        job;
  own_op_t                     own_op;
  cap_wr_t     [NUM_SPORT-1:0] cap_wr;
  logic        [NUM_SPORT-1:0] cap_chan;
  cap_own_t    [ NUM_CHAN-1:0] cap_own;
  scalar_req_t                 dbg_req;

  // Outputs this test reads only in part, or not at all
  /* verilator lint_off UNUSEDSIGNAL */
  strm_rsp_t   [ NUM_PORT-1:0] strm_rsp;
  bank_stat_t  [ NUM_BANK-1:0] bank_stat;
  ev_post_t    [ NUM_BANK-1:0] ev_post;
  logic                        kill_ack;
  logic        [ NUM_CHAN-1:0] chan_home;
  scalar_rsp_t                 dbg_rsp;
  scalar_rsp_t                 ctl_rsp;
  bus_rsp_t                    reg_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ak_mem u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_strm_req      (strm_req),
      .o_strm_rsp      (strm_rsp),
      .i_strm_ctl      (strm_ctl),
      .i_dma_wr_bank   ('0),
      .i_job_valid     (job_valid),
      .i_job_ready     ({NUM_UNIT{1'b1}}),
      .i_job           (job),
      .i_own_op        (own_op),
      .o_bank_stat     (bank_stat),
      .o_ev_post       (ev_post),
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
      .o_reg_rsp       (reg_rsp)
  );

  assign cap_wr   = '0;
  assign cap_chan = '0;
  assign cap_own  = '0;

  // ===========================================================================
  // Watchdog and checks
  // ===========================================================================

  int unsigned cycle;
  int          errors = 0;
  int          streams = 0;
  int          faults = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "ak_model_mem_tb: watchdog at cycle %0d", cycle);
  end

  task automatic fail(input string text);
    $error("ak_model_mem_tb: %s", text);
    errors++;
  endtask

  // ===========================================================================
  // Bank fill through the debug scalar port
  // ===========================================================================

  // Low 16 bits are small offsets, so that indirect streams mostly stay in
  // the bank; the upper bits name the word.
  function automatic logic [31:0] fill_value(logic [3:0] bank, logic [9:0] word);
    logic [7:0] offset;
    offset = word[7:0] * 8'd37 + {4'h0, bank} * 8'd11;
    return {bank, word, 10'h0, offset};
  endfunction

  task automatic write_word(input logic [3:0] bank, input logic [9:0] word,
                            input logic [31:0] data);
    dbg_req        <= '0;
    dbg_req.valid  <= 1'b1;
    dbg_req.write  <= 1'b1;
    dbg_req.strobe <= 4'hf;
    dbg_req.bank   <= bank;
    dbg_req.word   <= word;
    dbg_req.wdata  <= data;
    dbg_req.debug  <= 1'b1;
    @(posedge clk);
    while (!dbg_rsp.ready) @(posedge clk);
    dbg_req.valid <= 1'b0;
    while (!dbg_rsp.rvalid) @(posedge clk);
  endtask

  // ===========================================================================
  // One read stream on port CMAC0_A
  // ===========================================================================

  task automatic read_stream(input logic [31:0] word0, input logic [31:0] word1);
    int unsigned       expected    [2048];
    int                count;
    int                first_fault;
    int                element;
    int                lanes_seen;
    bit                got_last;
    bit                got_fault;
    logic        [3:0] bank;
    int                waited;

    count = ak_model_agen(word0, word1, expected);
    first_fault = count < 0 ? -count - 1 : -1;
    bank = word1[23:20];

    // take a ticket with a job naming the bank, then load the port
    job            <= '0;
    job.unit       <= UNIT_CMAC0;
    job.group      <= GROUP_W'(TEST_GROUP);
    job.desc_valid <= 4'b0001;
    job.desc[0]    <= sdesc_t'({word1[27:0], word0});
    job.ticket[0]  <= bank_stat[word1[23:20]].ticket_next;
    job_valid      <= 6'b000001;
    @(posedge clk);
    job_valid <= '0;
    @(posedge clk);
    strm_ctl[PORT_CMAC0_A].load <= 1'b1;
    strm_ctl[PORT_CMAC0_A].desc <= sdesc_t'({word1[27:0], word0});
    @(posedge clk);
    strm_ctl[PORT_CMAC0_A].load <= 1'b0;

    // collect beats with some backpressure
    element    = 0;
    got_last   = 0;
    got_fault  = 0;
    waited     = 0;
    lanes_seen = 0;
    while (!got_last && !got_fault && waited < STREAM_CYCLES) begin
      strm_req[PORT_CMAC0_A].rd_ready <= ($urandom_range(0, 3) != 0);
      @(posedge clk);
      waited++;
      if (strm_rsp[PORT_CMAC0_A].rd_valid && strm_req[PORT_CMAC0_A].rd_ready) begin
        for (int lane = 0; lane < NUM_LANE; lane++) begin
          if (!strm_rsp[PORT_CMAC0_A].rd_mask[lane]) continue;
          if (first_fault >= 0 && element >= first_fault) begin
            fail($sformatf(
                 "stream %0d: element %0d delivered at or past the fault", streams, element));
          end else if (strm_rsp[PORT_CMAC0_A].rd_data[lane] != fill_value(
                  bank, 10'(expected[element])
              )) begin
            fail($sformatf(
                 "stream %0d (%08h %08h): element %0d read %08h, model address %0d",
                 streams,
                 word0,
                 word1,
                 element,
                 strm_rsp[PORT_CMAC0_A].rd_data[lane],
                 expected[element]
                 ));
          end
          element++;
          lanes_seen++;
        end
        got_last = strm_rsp[PORT_CMAC0_A].rd_last;
      end
      if (strm_rsp[PORT_CMAC0_A].fault) got_fault = 1;
    end
    strm_req[PORT_CMAC0_A].rd_ready <= 1'b0;

    // outcome
    if (first_fault >= 0) begin
      faults++;
      if (!got_fault)
        fail($sformatf(
             "stream %0d (%08h %08h): no fault, model faults element %0d",
             streams,
             word0,
             word1,
             first_fault
             ));
      if (got_last) fail($sformatf("stream %0d: rd_last on a faulting stream", streams));
    end else begin
      if (got_fault)
        fail($sformatf(
             "stream %0d (%08h %08h): fault after %0d elements, model has none",
             streams,
             word0,
             word1,
             element
             ));
      if (!got_last || element != count) begin
        fail($sformatf(
             "stream %0d (%08h %08h): %0d elements, last %0b, model %0d",
             streams,
             word0,
             word1,
             element,
             got_last,
             count
             ));
      end
    end

    // drop and let the serving count move on
    @(posedge clk);
    strm_ctl[PORT_CMAC0_A].drop <= 1'b1;
    strm_ctl[PORT_CMAC0_A].desc <= sdesc_t'({word1[27:0], word0});
    @(posedge clk);
    strm_ctl[PORT_CMAC0_A].drop <= 1'b0;
    repeat (4) @(posedge clk);
    streams++;
  endtask

  // ===========================================================================
  // Random descriptors of every mode
  // ===========================================================================

  // Helpers take whole ints and keep the low bits of each field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] make_word0(int base, int step, int count);
    return {11'(count), 11'(step), 10'(base)};
  endfunction

  function automatic logic [31:0] make_word1(int lo, int hi, int bank, int mode);
    return {4'h0, 1'b0, 3'(mode), 4'(bank), 10'(hi), 10'(lo)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic random_descriptor(output logic [31:0] word0, output logic [31:0] word1);
    int mode;
    int base;
    int step;
    int count;
    int lo;
    int hi;
    mode  = $urandom_range(0, 7);
    base  = $urandom_range(0, 1023);
    count = $urandom_range(1, 64);
    lo    = $urandom_range(0, 3) == 0 ? $urandom_range(0, 1023) : 0;
    hi    = $urandom_range(0, 3) == 0 ? $urandom_range(0, 1023) : 1023;
    case (mode)
      1: step = $urandom_range(0, 2047);
      2: step = $urandom_range(0, 7) | (($urandom_range(0, 1) != 0) ? 32'h7f8 : 32'h0);
      3: step = $urandom_range(0, 1023);
      4: step = $urandom_range(0, 11);
      5: step = $urandom_range(0, 6);
      6: begin
        step  = $urandom_range(1, 5);
        step  = step | ($urandom_range(0, step - 1) << 3) | ($urandom_range(0, 1) << 6);
        count = 4 ** (step & 7);
        base  = (base / count) * count;
      end
      default: step = $urandom_range(0, 2047);
    endcase
    word0 = make_word0(base, step, count);
    word1 = make_word1(lo, hi, $urandom_range(0, TEST_BANKS - 1), mode);
  endtask

  task automatic random_stream();
    logic [31:0] word0;
    logic [31:0] word1;
    random_descriptor(word0, word1);
    read_stream(word0, word1);
  endtask

  // ===========================================================================
  // One write stream on port CMAC0_D, descriptor slot 2
  // ===========================================================================

  // Only streams without a bounds fault are written, because the elements
  // before a fault may or may not reach the bank. The model image is updated
  // in element order and compared with the banks at the end.
  int writes = 0;

  task automatic write_stream();
    logic        [31:0] word0;
    logic        [31:0] word1;
    int unsigned        expected[2048];
    int                 count;
    int                 element;
    int                 waited;
    logic        [ 3:0] bank;
    logic        [31:0] value;

    do begin
      random_descriptor(word0, word1);
      word1[27] = 1'b1;
      count = ak_model_agen(word0, word1, expected);
    end while (count <= 0 || word1[26:24] == 3'd3);
    bank = word1[23:20];

    job            <= '0;
    job.unit       <= UNIT_CMAC0;
    job.group      <= GROUP_W'(TEST_GROUP);
    job.desc_valid <= 4'b0100;
    job.desc[2]    <= sdesc_t'({word1[27:0], word0});
    job.ticket[2]  <= bank_stat[word1[23:20]].ticket_next;
    job_valid      <= 6'b000001;
    @(posedge clk);
    job_valid <= '0;
    @(posedge clk);
    strm_ctl[PORT_CMAC0_D].load <= 1'b1;
    strm_ctl[PORT_CMAC0_D].desc <= sdesc_t'({word1[27:0], word0});
    @(posedge clk);
    strm_ctl[PORT_CMAC0_D].load <= 1'b0;

    // beats of four elements, the last one masked
    element = 0;
    waited  = 0;
    while (element < count && waited < STREAM_CYCLES) begin
      strm_req[PORT_CMAC0_D].wr_valid <= ($urandom_range(0, 3) != 0);
      for (int lane = 0; lane < NUM_LANE; lane++) begin
        value = {8'(writes), 12'(element + lane), 12'h5a5};
        strm_req[PORT_CMAC0_D].wr_data[lane] <= value;
        strm_req[PORT_CMAC0_D].wr_mask[lane] <= (element + lane < count);
      end
      @(posedge clk);
      waited++;
      if (strm_req[PORT_CMAC0_D].wr_valid && strm_rsp[PORT_CMAC0_D].wr_ready) begin
        for (int lane = 0; lane < NUM_LANE && element + lane < count; lane++) begin
          ak_model_load_word(32'h8_0000 + 32'(bank) * 32'h1000 + expected[element+lane] * 4,
                             strm_req[PORT_CMAC0_D].wr_data[lane]);
        end
        element += NUM_LANE;
      end
    end
    strm_req[PORT_CMAC0_D].wr_valid <= 1'b0;
    if (element < count)
      fail($sformatf("write stream %0d: only %0d of %0d elements taken", writes, element, count));

    // the written port is dropped once idle
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!strm_rsp[PORT_CMAC0_D].idle && waited < STREAM_CYCLES);
    if (!strm_rsp[PORT_CMAC0_D].idle) fail($sformatf("write stream %0d never became idle", writes));
    strm_ctl[PORT_CMAC0_D].drop <= 1'b1;
    strm_ctl[PORT_CMAC0_D].desc <= sdesc_t'({word1[27:0], word0});
    @(posedge clk);
    strm_ctl[PORT_CMAC0_D].drop <= 1'b0;
    repeat (4) @(posedge clk);
    writes++;
  endtask

  task automatic compare_banks();
    int mismatches = 0;
    for (int bank = 0; bank < TEST_BANKS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        dbg_req       <= '0;
        dbg_req.valid <= 1'b1;
        dbg_req.bank  <= BANK_W'(bank);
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
                 "bank %0d word %0d holds %08h after the write streams, model %08h",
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
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    rst_n     = 1'b0;
    strm_req  = '0;
    strm_ctl  = '0;
    job_valid = '0;
    job       = '0;
    own_op    = '0;
    dbg_req   = '0;
    ak_model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int bank = 0; bank < TEST_BANKS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        write_word(4'(bank), 10'(word), fill_value(4'(bank), 10'(word)));
        ak_model_load_word(32'h8_0000 + 32'(bank) * 32'h1000 + 32'(word) * 4, fill_value(
                           4'(bank), 10'(word)));
      end
    end

    // the streams' group claims the banks, because only an owner's job may
    // connect a port to a bank
    for (int bank = 0; bank < TEST_BANKS; bank++) begin
      own_op        <= '0;
      own_op.valid  <= 1'b1;
      own_op.op     <= BOP_CLAIM;
      own_op.bank   <= BANK_W'(bank);
      own_op.group  <= GROUP_W'(TEST_GROUP);
      own_op.target <= GROUP_W'(TEST_GROUP);
      @(posedge clk);
      own_op <= '0;
      repeat (2) @(posedge clk);
    end

    for (int n = 0; n < rounds; n++) random_stream();
    for (int n = 0; n < rounds / 2; n++) write_stream();
    compare_banks();

    $display(
        "ak_model_mem_tb: %0d read streams, %0d with a bounds fault, %0d write streams, %0d errors",
        streams, faults, writes, errors);
    if (errors == 0) $display("ak_model_mem_tb: PASS");
    else $fatal(1, "ak_model_mem_tb: FAIL");
    $finish;
  end

endmodule
