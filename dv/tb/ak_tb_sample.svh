// =============================================================================
// ak_tb_sample.svh : radio and ADC models on the sample ports
// =============================================================================

class ak_sample_port;

  int        index;
  bit [11:0] stim_i[$];
  bit [11:0] stim_q[$];
  int        next;
  bit        wrap;

  // Samples the design took (valid while out of reset), in order
  bit [11:0] taken_i[$];
  bit [11:0] taken_q[$];

  function new(int index);
    this.index = index;
  endfunction

  function void clear();
    stim_i.delete();
    stim_q.delete();
    next = 0;
  endfunction

  function bit has_sample();
    return next < stim_i.size() || (wrap && stim_i.size() > 0);
  endfunction

  function void take(output bit [11:0] i_value, output bit [11:0] q_value);
    if (next >= stim_i.size()) next = 0;
    i_value = stim_i[next];
    q_value = stim_q[next];
    next++;
  endfunction

  // File of "III QQQ" lines, 12-bit two's complement in hex
  function bit load_file(string path);
    int        fd;
    bit [31:0] i_value;
    bit [31:0] q_value;
    clear();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%h %h\n", i_value, q_value) == 2) begin
      stim_i.push_back(i_value[11:0]);
      stim_q.push_back(q_value[11:0]);
    end
    $fclose(fd);
    return stim_i.size() > 0;
  endfunction

  // Complex tone of frequency cycles_per_sample, amplitude in LSBs
  function void gen_tone(int count, real cycles_per_sample, real amplitude, real phase = 0.0);
    real angle;
    clear();
    for (int n = 0; n < count; n++) begin
      angle = 2.0 * 3.14159265358979 * (cycles_per_sample * n) + phase;
      stim_i.push_back(12'($rtoi(amplitude * $cos(angle))));
      stim_q.push_back(12'($rtoi(amplitude * $sin(angle))));
    end
  endfunction

  // Uniform random samples over the full 12-bit range
  function void gen_random(int count);
    clear();
    for (int n = 0; n < count; n++) begin
      stim_i.push_back(12'($urandom));
      stim_q.push_back(12'($urandom));
    end
  endfunction

endclass

class ak_sample_driver;

  virtual ak_sample_if vif;
  ak_tb_model          model;
  ak_sample_port       port[NUM_SPORT];

  // Ports of one strobe group present their samples in the same cycle. Group
  // g is numbered after a port and has its own period (0 stops it).
  int                  group_of[NUM_SPORT];
  int                  period[NUM_SPORT];
  int                  jitter;
  int                  countdown[NUM_SPORT];
  bit                  enabled;

  // Strobes are held back while set; no sample is skipped, only delayed
  bit                  hold;

  bit [NUM_SPORT-1:0]  driven;
  bit [11:0]           driven_i[NUM_SPORT];
  bit [11:0]           driven_q[NUM_SPORT];

  function new(virtual ak_sample_if vif, ak_tb_model model, int sample_period, int jitter);
    this.vif    = vif;
    this.model  = model;
    this.jitter = jitter;
    for (int p = 0; p < NUM_SPORT; p++) begin
      port[p]      = new(p);
      group_of[p]  = p;
      period[p]    = sample_period;
      countdown[p] = 0;
    end
  endfunction

  function void init();
    vif.valid    = '0;
    vif.sample_i = '0;
    vif.sample_q = '0;
  endfunction

  function int taken(int p);
    return port[p].taken_i.size();
  endfunction

  // Holds strobes and waits until none is in flight to the design
  task pause();
    hold = 1;
    repeat (2) @(vif.cb);
  endtask

  function void resume();
    hold = 0;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  task run();
    bit [NUM_SPORT-1:0]            valid;
    bit [NUM_SPORT-1:0][ADC_W-1:0] value_i;
    bit [NUM_SPORT-1:0][ADC_W-1:0] value_q;
    bit [NUM_SPORT-1:0]            group_due;
    int                            model_i[NUM_SPORT];
    int                            model_q[NUM_SPORT];

    forever begin
      @(vif.cb);

      // Samples presented at this edge count as taken only out of reset
      if (vif.cb.rst_n && driven != '0) begin
        for (int p = 0; p < NUM_SPORT; p++) begin
          model_i[p] = int'($signed(driven_i[p]));
          model_q[p] = int'($signed(driven_q[p]));
          if (driven[p]) begin
            port[p].taken_i.push_back(driven_i[p]);
            port[p].taken_q.push_back(driven_q[p]);
          end
        end
        if (model != null) begin
          model.sync();
          model.sample_cycle(driven, model_i, model_q);
        end
      end

      // Strobe groups count down together
      group_due = '0;
      for (int g = 0; g < NUM_SPORT; g++) begin
        bit used = 0;
        for (int p = 0; p < NUM_SPORT; p++) used |= (group_of[p] == g);
        if (!used || !enabled || period[g] <= 0) continue;
        if (countdown[g] == 0 && hold) continue;
        if (countdown[g] == 0) begin
          group_due[g] = 1'b1;
          countdown[g] = period[g] - 1 + (jitter > 0 ? $urandom_range(jitter) : 0);
        end else begin
          countdown[g]--;
        end
      end

      for (int p = 0; p < NUM_SPORT; p++) begin
        value_i[p] = 12'($urandom);
        value_q[p] = 12'($urandom);
        valid[p]   = 1'b0;
        if (group_due[group_of[p]] && port[p].has_sample()) begin
          port[p].take(value_i[p], value_q[p]);
          valid[p] = 1'b1;
        end
        driven[p]   = valid[p];
        driven_i[p] = value_i[p];
        driven_q[p] = value_q[p];
      end
      vif.cb.valid    <= valid;
      vif.cb.sample_i <= value_i;
      vif.cb.sample_q <= value_q;
    end
  endtask

endclass
