// =============================================================================
// tb_fv_mem.sv : random legal traffic for the ownership properties
// =============================================================================

module tb_fv_mem;
  import ak_pkg::*;
  import ak_mem_pkg::*;

  localparam int unsigned NB = 4;
  localparam int unsigned NP = 5;
  localparam int unsigned WATCHDOG = 40000;
  localparam port_e PORT_OF[NP] = '{
      PORT_CMAC0_A,
      PORT_CMAC0_B,
      PORT_CMAC0_D,
      PORT_DMA_TO,
      PORT_DMA_FROM
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ===========================================================================
  // Harness inputs
  // ===========================================================================

  logic                              job_valid;
  logic                              job_ready;
  logic                              job_dma;
  logic                              job_fast;
  logic                              job_dir;
  logic [          1:0]              job_group;
  logic [ NUM_DESC-1:0]              job_desc_valid;
  logic [ NUM_DESC-1:0][        1:0] job_bank;
  logic                              op_valid;
  logic [          1:0]              op_kind;
  logic [          1:0]              op_bank;
  logic [          1:0]              op_group;
  logic [          1:0]              op_target;
  logic [       NP-1:0]              load;
  logic [       NP-1:0]              drop;
  logic [       NP-1:0][        1:0] ctl_bank;
  logic                              kill_valid;
  logic [          3:0]              kill_groups;
  logic [ NUM_CHAN-1:0]              cap_own_valid;
  logic [ NUM_CHAN-1:0][        1:0] cap_own_op;
  logic [ NUM_CHAN-1:0][        3:0] cap_own_banks;
  logic [ NUM_CHAN-1:0][        1:0] cap_own_group;
  logic [NUM_SPORT-1:0]              cap_valid;
  logic [NUM_SPORT-1:0][        1:0] cap_bank;
  logic [NUM_SPORT-1:0][WORD_AW-1:0] cap_word;
  logic [NUM_SPORT-1:0]              cap_chan;
  logic                              scl_valid;
  logic                              scl_write;
  logic [          3:0]              scl_strobe;
  logic [          1:0]              scl_bank;
  logic [          1:0]              scl_group;
  logic [  WORD_AW-1:0]              scl_word;
  logic                              dbg_valid;
  logic [          1:0]              dbg_bank;
  logic                              reg_valid;
  logic                              reg_write;
  logic [          1:0]              reg_bank;
  logic                              reg_bind;
  logic                              reg_chan;

  ak_fv_mem dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_job_valid     (job_valid),
      .i_job_ready     (job_ready),
      .i_job_dma       (job_dma),
      .i_job_fast      (job_fast),
      .i_job_dir       (job_dir),
      .i_job_group     (job_group),
      .i_job_desc_valid(job_desc_valid),
      .i_job_bank      (job_bank),
      .i_op_valid      (op_valid),
      .i_op_kind       (op_kind),
      .i_op_bank       (op_bank),
      .i_op_group      (op_group),
      .i_op_target     (op_target),
      .i_load          (load),
      .i_drop          (drop),
      .i_ctl_bank      (ctl_bank),
      .i_kill_valid    (kill_valid),
      .i_kill_groups   (kill_groups),
      .i_cap_own_valid (cap_own_valid),
      .i_cap_own_op    (cap_own_op),
      .i_cap_own_banks (cap_own_banks),
      .i_cap_own_group (cap_own_group),
      .i_cap_valid     (cap_valid),
      .i_cap_bank      (cap_bank),
      .i_cap_word      (cap_word),
      .i_cap_chan      (cap_chan),
      .i_scl_valid     (scl_valid),
      .i_scl_write     (scl_write),
      .i_scl_strobe    (scl_strobe),
      .i_scl_bank      (scl_bank),
      .i_scl_group     (scl_group),
      .i_scl_word      (scl_word),
      .i_dbg_valid     (dbg_valid),
      .i_dbg_bank      (dbg_bank),
      .i_reg_valid     (reg_valid),
      .i_reg_write     (reg_write),
      .i_reg_bank      (reg_bank),
      .i_reg_bind      (reg_bind),
      .i_reg_chan      (reg_chan)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned          cycles;
  int unsigned          rounds;
  int unsigned          kill_hold;
  int unsigned          kill_gap;
  int unsigned          kills;
  int unsigned          jobs;
  int unsigned          ops;
  int unsigned          grants;
  logic                 ring_apart;
  logic        [NP-1:0] port_busy;
  logic        [NP-1:0] fast_ports;
  logic                 scl_pending;
  logic                 scl_taken;
  logic                 dbg_taken;
  logic  [NUM_CHAN-1:0] handed;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic idle_inputs();
    job_valid      = 1'b0;
    job_ready      = 1'b1;
    job_dma        = 1'b0;
    job_fast       = 1'b0;
    job_dir        = 1'b0;
    job_group      = '0;
    job_desc_valid = '0;
    job_bank       = '0;
    op_valid       = 1'b0;
    op_kind        = '0;
    op_bank        = '0;
    op_group       = '0;
    op_target      = '0;
    load           = '0;
    drop           = '0;
    ctl_bank       = '0;
    cap_own_valid  = '0;
    cap_own_op     = '0;
    cap_own_banks  = '0;
    cap_own_group  = '0;
    cap_valid      = '0;
    cap_bank       = '0;
    cap_word       = '0;
    cap_chan       = '0;
    fast_ports     = '0;
    reg_valid      = 1'b0;
    reg_write      = 1'b0;
    reg_bank       = '0;
    reg_bind       = 1'b0;
    reg_chan       = 1'b0;
  endtask

  // Ownership operation on a random bank, legal for its final owner
  task automatic pick_op();
    bank_stat_t st;
    op_bank = 2'($urandom);
    st      = dut.stat[op_bank];
    if (st.ticket_full) return;
    op_target = 2'($urandom);
    if (st.owner_final.kind == OWN_FREE) begin
      op_kind  = 2'(BOP_CLAIM);
      op_group = 2'($urandom);
    end else if (st.owner_final.kind == OWN_GROUP) begin
      op_kind  = chance(50) ? 2'(BOP_GIVE) : 2'(BOP_RELEASE);
      op_group = st.owner_final.id[1:0];
    end else begin
      return;
    end
    op_valid = 1'b1;
  endtask

  // Job of the group that finally owns a random bank, on banks it owns
  task automatic pick_job();
    logic       [1:0] group;
    bank_stat_t       st;
    logic             all_quiet;
    st = dut.stat[2'($urandom)];
    if (st.owner_final.kind != OWN_GROUP) return;
    group     = st.owner_final.id[1:0];
    job_dma   = chance(25);
    job_dir   = chance(50);
    all_quiet = 1'b1;
    for (int i = 0; i < NUM_DESC; i++) begin
      logic [1:0] bank;
      logic       taken;
      bank  = 2'($urandom);
      taken = 1'b0;
      for (int k = 0; k < i; k++) if (job_desc_valid[k] && job_bank[k] == bank) taken = 1'b1;
      st = dut.stat[bank];
      if (!taken && chance(
              60
          ) && owner_eq(
              st.owner_final, group_owner(GROUP_W'(group))
          ) && !st.ticket_full) begin
        job_desc_valid[i] = 1'b1;
        job_bank[i]       = bank;
        if (!st.quiet) all_quiet = 1'b0;
      end
    end
    if (job_desc_valid == '0) return;
    job_group = group;
    job_valid = 1'b1;
    job_ready = chance(80);
    // fast start only on quiet banks and on ports that are free
    job_fast  = all_quiet && chance(30);
    for (int i = 0; i < NUM_DESC; i++) begin
      int unsigned k;
      k = job_dma ? (job_dir ? 3 : 4) : i;
      if (job_desc_valid[i] && k < NP && port_busy[k]) job_fast = 1'b0;
    end
    if (job_fast && job_ready) begin
      for (int i = 0; i < NUM_DESC; i++) begin
        int unsigned k;
        k = job_dma ? (job_dir ? 3 : 4) : i;
        if (job_desc_valid[i] && k < NP && (!job_dma || i == 0)) fast_ports[k] = 1'b1;
      end
    end
  endtask

  // Units: load the serving job's port when it is free, drop it later
  task automatic drive_units();
    logic [NP-1:0] claimed;
    claimed = '0;
    for (int b = 0; b < NB; b++) begin
      logic [2:0] k;
      k = dut.current[b].port;
      if (dut.used[b] != '0 && dut.current[b].kind == 2'd0 && dut.current[b].has_port && k < NP &&
          !claimed[k] && !fast_ports[k] && !dut.load_r[k] && !dut.drop_r[k] && !dut.load_hit[b] && !dut.drop_hit[b]) begin
        if (!dut.current[b].started && !dut.current[b].void_tk && !port_busy[k] && !kill_valid && chance(
                40
            )) begin
          load[k]     = 1'b1;
          ctl_bank[k] = 2'(b);
          claimed[k]  = 1'b1;
        end else if (dut.current[b].started &&
                     // a unit drops a killed job within its acknowledge bound
                     (chance(20) || (kill_valid && kill_groups[dut.current[b].group])) &&
                     (!dut.u_mem.bank_conn[b] || dut.u_mem.bank_port[b] == PORT_W'(PORT_OF[k]))) begin
          drop[k]     = 1'b1;
          ctl_bank[k] = 2'(b);
          claimed[k]  = 1'b1;
        end
      end
    end
  endtask

  // A port counts as busy from its load until the drop has been seen
  always_comb begin
    for (int k = 0; k < NP; k++) begin
      port_busy[k] = dut.u_mem.port_conn[PORT_OF[k]] || dut.load_r[k];
      for (int b = 0; b < NB; b++) begin
        if (dut.used[b] != '0 && dut.current[b].kind == 2'd0 && dut.current[b].started &&
            dut.current[b].port == 3'(k))
          port_busy[k] = 1'b1;
      end
    end
  end

  task automatic drive_kill();
    if (kill_valid) begin
      if (dut.ack_seen_r) begin
        if (kill_hold == 0) begin
          kill_valid = 1'b0;
          kill_gap   = 2 + ($urandom % 6);
        end else begin
          kill_hold--;
        end
      end
    end else if (kill_gap != 0) begin
      kill_gap--;
    end else if (chance(2)) begin
      kill_valid = 1'b1;
      // mostly one group, sometimes several as one abort sequence kills
      kill_groups = chance(25) ? 4'($urandom | 1) : 4'(1) << ($urandom % 4);
      kill_hold  = $urandom % 3;
      kills++;
    end
  endtask

  task automatic drive_side();
    logic ring_quiet;

    // capture rings and bank control, rarely, and with +ring_apart never in an
    // issue cycle
    ring_quiet = ring_apart && (op_valid || job_valid);
    if (!ring_quiet && chance(3)) begin
      int c;
      c                = $urandom % NUM_CHAN;
      cap_own_valid[c] = 1'b1;
      cap_own_op[c]    = 2'($urandom % 3);
      // the front end hands a ring over only once the channel has it back.
      // The channel status is registered and still high in the cycle after
      // a hand-over, when the front end has already left TRIGGERED.
      if (cap_own_op[c] == 2'(COP_HAND) && (!dut.chan_home[c] || handed[c])) cap_own_valid[c] = 1'b0;
      cap_own_banks[c] = 4'($urandom);
      cap_own_group[c] = 2'($urandom);
      // and never to a group under kill, because the channel is disarmed
      // for the whole abort of its packet group
      if (cap_own_op[c] == 2'(COP_HAND) && kill_valid && kill_groups[cap_own_group[c]]) cap_own_valid[c] = 1'b0;
    end else if (!ring_quiet && chance(3)) begin
      reg_valid = 1'b1;
      reg_write = 1'b1;
      reg_bank  = 2'($urandom);
      reg_bind  = chance(60);
      reg_chan  = 1'($urandom);
    end else if (!ring_quiet && chance(30)) begin
      // one capture write to a bank bound to the channel of its port
      int p;
      logic [1:0] bank;
      p    = $urandom % NUM_SPORT;
      bank = 2'($urandom);
      if (dut.stat[bank].home.kind == OWN_CHAN) begin
        cap_valid[p] = 1'b1;
        cap_bank[p]  = bank;
        cap_word[p]  = WORD_AW'($urandom);
        cap_chan[p]  = dut.stat[bank].home.id[0];
      end
    end

    // scalar requests are held until taken
    if (!scl_pending && chance(15)) begin
      scl_valid = 1'b1;
      scl_pending = 1'b1;
      scl_write = chance(50);
      scl_strobe = chance(70) ? 4'hF : 4'($urandom);
      scl_bank = 2'($urandom);
      scl_group = dut.stat[scl_bank].owner.kind == OWN_GROUP && chance(80) ?
          dut.stat[scl_bank].owner.id[1:0] : 2'($urandom);
      scl_word = WORD_AW'($urandom);
    end
    if (!dbg_valid && chance(5)) begin
      dbg_valid = 1'b1;
      dbg_bank  = 2'($urandom);
    end
  endtask

  initial begin
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    ring_apart = $test$plusargs("ring_apart");
    idle_inputs();
    kill_valid  = 1'b0;
    kill_groups = '0;
    kill_hold   = 0;
    kill_gap    = 0;
    kills       = 0;
    jobs        = 0;
    ops         = 0;
    grants      = 0;
    scl_valid   = 1'b0;
    scl_write   = 1'b0;
    scl_strobe  = '0;
    scl_bank    = '0;
    scl_group   = '0;
    scl_word    = '0;
    scl_pending = 1'b0;
    dbg_valid   = 1'b0;
    dbg_bank    = '0;
    scl_taken   = 1'b0;
    dbg_taken   = 1'b0;
    handed      = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < rounds; cycles++) begin
      @(negedge clk);
      if (scl_taken) begin
        scl_valid   = 1'b0;
        scl_pending = 1'b0;
      end
      if (dbg_taken) dbg_valid = 1'b0;
      if (dut.u_mem.scl.valid && !dut.scl_debug_r) grants++;
      idle_inputs();
      drive_kill();
      if (chance(50)) begin
        pick_job();
        if (!job_valid) pick_op();
      end else begin
        pick_op();
        if (!op_valid) pick_job();
      end
      drive_units();
      drive_side();
      if (cap_own_valid != '0 || reg_valid) cap_valid = '0;
      for (int c = 0; c < NUM_CHAN; c++) handed[c] = cap_own_valid[c] && cap_own_op[c] == 2'(COP_HAND);
      if (job_valid && job_ready) jobs++;
      if (op_valid) ops++;
      #1;
      scl_taken = scl_valid && dut.ctl_rsp.ready;
      dbg_taken = dbg_valid && dut.dbg_rsp.ready;
    end
    $display("tb_fv_mem: %0d cycles, %0d jobs, %0d operations, %0d kills, %0d scalar access cycles",
             rounds, jobs, ops, kills, grants);
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG + rounds) begin
      $error("tb_fv_mem: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

endmodule
