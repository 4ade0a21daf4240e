// =============================================================================
// ak_model_dpi_tb.sv : DPI binding check of the reference model
// =============================================================================

module ak_model_dpi_tb;

  `include "ak_model_dpi.svh"

  int unsigned desc       [   8];
  int unsigned param      [   4];
  int unsigned result     [   2];
  int unsigned addr       [2048];
  int          i_value    [   5];
  int          q_value    [   5];
  int          causes     [  32];
  int unsigned data;
  int          errors = 0;
  int          verdict;
  int          count;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $error("dpi: %s", what);
      errors++;
    end
  endtask

  initial begin
    ak_model_reset();
    ak_model_set_time(0);

    // memories
    ak_model_load_word(32'h1_0000, 32'hcafe_f00d);
    check(ak_model_read_word(32'h1_0000) == 32'hcafe_f00d, "DTCM backdoor");
    check(ak_model_apb_write(32'h8_1004, 32'h1234_5678, 32'hf) == 0, "APB bank write");
    check(ak_model_apb_read(32'h8_1004, data) == 0 && data == 32'h1234_5678, "APB bank read");
    check(ak_model_apb_write(32'h2_0000, 0, 32'hf) == 1, "write to ID is an error");
    check(ak_model_apb_read(32'h2_0000, data) == 0 && data == 32'h414b_0100, "ID value");

    // context 0 runs "addi a0, x0, 5" at 0x100
    ak_model_load_word(32'h100, 32'h0050_0513);
    check(ak_model_apb_write(32'h2_0108, 32'h100, 32'hf) == 0, "CTX_PC");
    check(ak_model_apb_write(32'h2_0100, 1, 32'hf) == 0, "START");
    verdict = ak_model_retire(0, 32'h100, 32'h0050_0513, 1, 10, 5, 0, 0, 0, 0);
    check(verdict == 0, $sformatf("retire match: %s", ak_model_error()));
    check(ak_model_reg(0, 10) == 5, "register after retire");
    verdict = ak_model_retire(0, 32'h104, 32'h0050_0513, 1, 10, 5, 0, 0, 0, 0);
    check(verdict == 1, "retire mismatch is reported");

    // address generator: linear 8 words from 4
    count = ak_model_agen(32'h0100_0004, 32'h000f_fc00, addr);
    check(count == 8 && addr[0] == 4 && addr[7] == 11, "linear sequence");

    // VMUL of bank 0 by bank 1 into bank 2, shift 14
    for (int k = 0; k < 4; k++) begin
      ak_model_load_word(32'h8_0000 + 4 * k, 32'h0000_4000);
      ak_model_load_word(32'h8_1000 + 4 * k, 32'h0000_0100 * (k + 1));
    end
    desc = '{
        32'h0080_0000,
        32'h000f_fc00,
        32'h0080_0000,
        32'h001f_fc00,
        32'h0080_0000,
        32'h082f_fc00,
        0,
        0
    };
    param = '{14, 0, 0, 0};
    check(ak_model_run_job(0, 4, 7, desc, param, result) == 0, "VMUL status");
    check(result[1] == 0, "VMUL saturation count");
    check(ak_model_read_word(32'h8_2008) == 32'h0000_0300, "VMUL lane 2");

    // an abort that nobody requested is reported at the restart
    check(ak_model_abort(3, 0) == 0, "abort start");
    check(ak_model_abort_end(3) == 1, "unrequested abort reported");

    // a set of two groups, one with an unarmed deadline miss, and a second
    // sequence naming a group whose first one still runs
    causes = '{default: 0};
    causes[5] = 1;
    check(ak_model_abort_set(32'h0000_0060, causes) == 1, "miss of an unarmed group in a set reported");
    check(ak_model_abort_set(32'h0000_0040, causes) == 1, "group in a running sequence reported");
    check(ak_model_abort_end_set(32'h0000_0060) == 1, "unrequested software abort of group 6 reported");

    // capture of one strobed cycle does nothing while disabled
    i_value = '{1, 2, 3, 4, 5};
    q_value = '{0, 0, 0, 0, 0};
    ak_model_sample_cycle(1, i_value, q_value);

    if (errors == 0) $display("ak_model_dpi_tb: PASS");
    else $fatal(1, "ak_model_dpi_tb: %0d errors", errors);
    $finish;
  end

endmodule
