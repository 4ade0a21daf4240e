// =============================================================================
// ak_vit_check.sv : Viterbi job checks and output word counts
// =============================================================================

module ak_vit_check
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input job_t               i_job,
    input logic [UNDEC_W-1:0] i_undec,
    input logic [        4:0] i_tau_start,
    input logic               i_header_ok,

    // Checks at the start
    output logic               o_check_bad,
    output logic [COUNT_W-1:0] o_first_words,

    // Checks after the restored header
    output logic               o_rcheck_bad,
    output logic [COUNT_W-1:0] o_cont_words,
    output logic [        1:0] o_carry_bytes
);

  vit_cfg_t cfg;

  assign cfg = vit_cfg(i_job.param[2:0]);

  // ===========================================================================
  // Configuration checks
  // ===========================================================================

  logic [  WORD_AW:0] out_window;
  logic [WORD_AW+1:0] state_end;
  logic [WORD_AW+1:0] out_end;
  logic               state_bad;
  logic               flags_bad;
  logic               pattern_bad;
  logic [  REL_W-1:0] first_bits;
  logic               chained;

  assign out_window = full_count(i_job.desc[VPORT_OUT].count);
  assign state_end = (WORD_AW + 2)'(cfg.state_off) + (WORD_AW + 2)'(STATE_WORDS);
  assign out_end = (WORD_AW + 2)'(i_job.desc[VPORT_OUT].base) + (WORD_AW + 2)'(out_window);
  assign chained = !(cfg.first && cfg.last);
  assign flags_bad = (cfg.first == cfg.cont);
  assign pattern_bad = ((cfg.keep0 | cfg.keep1) & PAT_LEN'((9'd2 << cfg.period_m1) - 1'b1)) == '0;
  assign state_bad   = chained && ((state_end > (WORD_AW + 2)'(BANK_WORDS))
                    || (cfg.state_off < i_job.desc[VPORT_OUT].lo)
                    || (state_end - 1'b1 > (WORD_AW + 2)'(i_job.desc[VPORT_OUT].hi))
                    || ((WORD_AW + 2)'(cfg.state_off) < out_end
                        && (WORD_AW + 2)'(i_job.desc[VPORT_OUT].base) < state_end));
  assign first_bits = out_bits(REL_W'(cfg.len), cfg.last);
  assign o_first_words = out_count(first_bits, 2'd0, cfg.last);

  assign o_check_bad = (i_job.op != VIT_OP_DECODE)
                    || !i_job.desc_valid[VPORT_IN] || !i_job.desc_valid[VPORT_OUT]
                    || (i_job.desc_valid[3:2] != '0)
                    || (i_job.desc[VPORT_IN].dir != DIR_READ)
                    || (i_job.desc[VPORT_IN].mode != AM_LINEAR)
                    || (cfg.g0 == '0) || (cfg.g1 == '0)
                    || pattern_bad || (cfg.len == '0) || flags_bad || state_bad
                    || (cfg.first && (o_first_words > out_window));

  // ===========================================================================
  // Restored header: carried bits and output words
  // ===========================================================================

  logic [REL_W-1:0] cont_end;
  logic [REL_W-1:0] cont_bits;
  logic [      4:0] carry_start;

  assign cont_end      = REL_W'(i_undec) + REL_W'(cfg.len);
  assign cont_bits     = out_bits(cont_end, cfg.last);
  assign carry_start   = i_tau_start - i_undec[4:0];
  assign o_carry_bytes = carry_start[4:3];
  assign o_cont_words  = out_count(cont_bits, o_carry_bytes, cfg.last);
  assign o_rcheck_bad  = !i_header_ok || (o_cont_words > out_window);

  // Fields the checks do not read
  logic unused;
  assign unused = ^{carry_start[2:0], i_job, cfg};

endmodule
