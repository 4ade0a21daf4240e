// =============================================================================
// ak_tb_env.svh : testbench environment and reset control
// =============================================================================

typedef class ak_tb_test;
typedef class ak_tb_test_list;

class ak_tb_env;

  virtual ak_sys_if    sys;
  virtual ak_apb_if    apb_vif;
  virtual ak_axi_if    axi_vif;
  virtual ak_sample_if smp_vif;
  virtual ak_trace_if  trc_vif;

  ak_tb_cfg            cfg;
  ak_tb_model          model;
  ak_tb_scoreboard     sb;
  ak_apb_driver        apb;
  ak_axi_mem           axi;
  ak_sample_driver     samples;
  ak_retire_monitor    retire_mon;
  ak_gain_monitor      gain_mon;
`ifdef AK_TB_CAPTURE
  ak_capture_monitor   cap_mon;
`endif

  int unsigned         resets;

  function new(virtual ak_sys_if sys, virtual ak_apb_if apb_vif, virtual ak_axi_if axi_vif,
               virtual ak_sample_if smp_vif, virtual ak_trace_if trc_vif);
    this.sys     = sys;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    this.smp_vif = smp_vif;
    this.trc_vif = trc_vif;

    cfg   = new();
    model = new(cfg.use_model, sys);
    sb    = new(model);
    apb   = new(apb_vif, cfg.apb_timeout, cfg.apb_gap_max);
    axi   = new(axi_vif, cfg.axi_ready_pct, cfg.axi_latency_min, cfg.axi_latency_max,
                cfg.axi_error_pct);
    samples    = new(smp_vif, model, cfg.sample_period, cfg.sample_jitter);
    retire_mon = new(trc_vif, sb);
    gain_mon   = new(smp_vif);
`ifdef AK_TB_CAPTURE
    cap_mon    = new(trc_vif, smp_vif, model);
    sb.cap     = cap_mon;
`endif
    apb.sb     = sb;
    sb.check_pick  = int'(cfg.check_pick);
    sb.units_built = cfg.units_built;
    ak_tb_log::test_name = cfg.test;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  task assert_reset();
    sys.cb.rst_n <= 1'b0;
    @(sys.cb);
    sb.reset();
    resets++;
  endtask

  // Releases reset so that the next edge is the first one sampled high
  task release_reset();
    sys.cb.rst_n <= 1'b1;
    model.released();
  endtask

  task reset(int cycles);
    assert_reset();
    repeat (cycles > cfg.reset_min ? cycles : cfg.reset_min) @(sys.cb);
    release_reset();
    @(sys.cb);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(sys.cb);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  task run();
    ak_tb_test test;

    ak_tb_log::info($sformatf("test %s seed %s model %s", cfg.test, cfg.seed_name,
                              model.active ? "on" : "off"));
    retire_mon.open_log(cfg.path(cfg.out_dir, "retire.log"));

    sys.rst_n = 1'b0;
    apb.init();
    axi.init();
    samples.init();
    fork
      axi.run();
      samples.run();
      retire_mon.run();
      gain_mon.run();
`ifdef AK_TB_CAPTURE
      cap_mon.run();
`endif
    join_none

    test = ak_tb_test_list::create(cfg.test, this);
    if (test == null) begin
      ak_tb_log::error($sformatf("no test named %s", cfg.test));
    end else begin
      test.body();
      test.finish();
    end
    ak_tb_log::info(axi.text());
    ak_tb_log::info($sformatf("apb: %0d transfers, %0d with PSLVERR", apb.transfers,
                              apb.errors_seen));
    ak_tb_log::info($sformatf("trace: %0d retired, %0d compared; %0d completions, %0d compared",
                              retire_mon.total(), sb.retire_checked, retire_mon.completions,
                              sb.completions_checked));
    ak_tb_log::info($sformatf("invariant: %0d scalar bank accesses and %0d jobs held against their owners",
                              sb.inv.scalar_checked, sb.inv.jobs_checked));
`ifdef AK_TB_CAPTURE
    ak_tb_log::info(cap_mon.text());
`else
    ak_tb_log::info("capture: the design has no capture trace, samples not accounted cycle by cycle");
`endif
    ak_tb_log::summary(cfg.seed_name);
  endtask

endclass
