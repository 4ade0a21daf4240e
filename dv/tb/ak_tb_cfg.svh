// =============================================================================
// ak_tb_cfg.svh : test knobs read from plusargs
// =============================================================================

class ak_tb_cfg;

  string test      = "apb_mem";
  string seed_name = "default";
  string out_dir   = "build/tb/run";
  string fw_dir    = "build/tb/fw";
  string stim_dir  = "build/tb/stim";

  // APB
  int apb_gap_max     = 3;
  int apb_timeout     = 4000;

  // AXI subordinate
  int axi_ready_pct   = 70;
  int axi_latency_min = 2;
  int axi_latency_max = 40;
  int axi_error_pct   = 0;

  // Sample ports
  int sample_period   = 9;
  int sample_jitter   = 0;

  // Reference model
  bit use_model       = 1;
  bit check_pick      = 0;
  int units_built     = -1;

  // Test size and shortest reset
  int iterations      = 200;
  int reset_min       = 0;

  function new();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed_name=%s", seed_name));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("fw=%s", fw_dir));
    void'($value$plusargs("stim=%s", stim_dir));
    void'($value$plusargs("apb_gap_max=%d", apb_gap_max));
    void'($value$plusargs("apb_timeout=%d", apb_timeout));
    void'($value$plusargs("axi_ready_pct=%d", axi_ready_pct));
    void'($value$plusargs("axi_latency_min=%d", axi_latency_min));
    void'($value$plusargs("axi_latency_max=%d", axi_latency_max));
    void'($value$plusargs("axi_error_pct=%d", axi_error_pct));
    void'($value$plusargs("sample_period=%d", sample_period));
    void'($value$plusargs("sample_jitter=%d", sample_jitter));
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("units_built=%d", units_built));
    void'($value$plusargs("reset_min=%d", reset_min));
    if ($test$plusargs("no_model")) use_model = 0;
    if ($test$plusargs("check_pick")) check_pick = 1;
`ifndef AK_TB_MODEL
    use_model = 0;
`endif
  endfunction

  function string path(string dir, string name);
    return {dir, "/", name};
  endfunction

endclass
