// =============================================================================
// ak_gate_pkg.sv : port-only tests for the synthesized netlist
// =============================================================================

package ak_gate_pkg;
  import ak_pkg::*;
  import ak_tb_pkg::*;

  // ===========================================================================
  // Capture, FFT job and result read through the ports
  // ===========================================================================

  // The netlist has no retire or completion trace to feed the reference
  // model, so the block is checked against the samples taken at the port and
  // the result by the double-precision FFT check of the run folder.
  class ak_gate_fft_capture extends ak_test_fft_capture;

    function new(ak_tb_env env);
      super.new(env);
    endfunction

    task run_capture();
      bit        reached;
      bit        armed;
      bit [31:0] start;
      bit [31:0] status;
      bit [31:0] result0;
      bit [31:0] result1;
      bit [31:0] drops;
      bit [31:0] output_block[N];
      int        fd;

      // Firmware, capture and trigger
      boot_program("fft_capture");
      start_capture(armed);
      if (!armed) return;
      wait_state(ST_READY, 2000, reached);
      if (!reached) return;

      // Input block
      env.apb.peek(MBOX_START, start);
      for (int n = 0; n < N; n++) env.apb.peek(ak_tb_regs::bank_word(bank, start + n), block[n]);
      check_block();
      dump("fft_in.hex", block);

      // FFT job on CMAC0
      env.apb.poke(ak_tb_regs::POST, 32'h1);
      wait_state(ST_DONE, 2000, reached);
      if (!reached) return;
      env.apb.peek(MBOX_STATUS, status);
      env.apb.peek(MBOX_RES0, result0);
      env.apb.peek(MBOX_RES1, result1);
      env.apb.peek(MBOX_DROP, drops);
      ak_tb_log::check(status[31] && status[2:0] == 3'(UNIT_CMAC0) && status[5:4] == 2'(CST_DONE),
                       $sformatf("fft: status word 0x%08h, expected valid, CMAC0, done", status));
      ak_tb_log::check(result1[20] == 1'b0, $sformatf("fft: output bank flag set in 0x%08h", result1));
      ak_tb_log::check(result1[15:0] == 16'h0, $sformatf("fft: %0d saturations", result1[15:0]));

      // Result for the check of the run folder
      for (int n = 0; n < N; n++) begin
        env.apb.peek(ak_tb_regs::bank_word(bank, start + n), output_block[n]);
      end
      dump("fft_out.hex", output_block);
      fd = $fopen(env.cfg.path(env.cfg.out_dir, "fft_result.txt"), "w");
      if (fd == 0) begin
        ak_tb_log::error("cannot write fft_result.txt");
        return;
      end
      $fdisplay(fd, "status %08h", status);
      $fdisplay(fd, "exponent %0d", $signed(result0));
      $fdisplay(fd, "result1 %08h", result1);
      $fdisplay(fd, "drops %0d", drops);
      $fclose(fd);
    endtask

    virtual task body();
      string path = env.cfg.path(env.cfg.stim_dir, "port0.txt");

      if (!env.samples.port[0].load_file(path) ||
          env.samples.port[0].stim_i.size() < FILE_SKIP + N) begin
        ak_tb_log::error($sformatf("fft: stimulus %s missing or shorter than %0d samples", path,
                                   FILE_SKIP + N));
        return;
      end
      env.samples.port[0].wrap = 1;
      env.samples.period[0] = env.cfg.sample_period;
      env.samples.enabled = 1;
      env.sb.set_live(RGN_DTCM, 1);
      env.sb.set_live(RGN_BANK, 1);
      env.reset(16);
      run_capture();
    endtask

  endclass

  // ===========================================================================
  // Reset from unknown state
  // ===========================================================================

  // Reset is held from time zero. The module's output monitor checks every
  // control output from the second edge in reset on; this test only gives it
  // enough cycles on each side of the release and one APB access after it.
  class ak_gate_reset_known extends ak_tb_test;

    function new(ak_tb_env env);
      super.new(env);
    endfunction

    virtual task body();
      bit [31:0] data;
      apb_status_e apb_status;

      env.reset(16);
      env.apb.read(ak_tb_regs::ID, data, apb_status, 0);
      ak_tb_log::check(apb_status == APB_OKAY && data == ak_tb_regs::ID_VALUE, $sformatf(
                       "reset: first-cycle read of ID returned 0x%08h (%s)", data,
                       apb_status.name()));
      env.wait_cycles(200);
    endtask

  endclass

endpackage
