// =============================================================================
// ak_mem_agen.sv : per-bank stream address generator
// =============================================================================

module ak_mem_agen
  import ak_pkg::*;
  import ak_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load and flush
    input bank_cmd_t i_cmd,

    // Offered access and its acceptance, the grant taken without the load
    // and flush of i_cmd, which win over it here
    output acc_t o_acc,
    input  logic i_go,

    // Index words returned from table reads
    input logic [NUM_LANE-1:0]            i_tab_valid,
    input logic [NUM_LANE-1:0][IDX_W-1:0] i_tab_data,

    // Status
    output logic o_busy,
    output logic o_fault,
    output logic o_dir
);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_INIT  = 3'd1,
    ST_RUN   = 3'd2,
    ST_TWAIT = 3'd3,
    ST_DONE  = 3'd4,
    ST_FAULT = 3'd5,
    ST_SETUP = 3'd6
  } state_e;

  // Lane accumulators of the strided and circular modes. A strided lane moves
  // by at most 4,092 per group from an address inside the bank, and the first
  // address outside it faults the stream, so every checked address is exact.
  typedef logic signed [ACC_W-1:0] acc_w_t;

  // Group addresses and their offsets from the base, wide enough for an index
  // word added to the base
  typedef logic signed [OFF_W-1:0] offset_t;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                                   state_r;
  logic        [         1:0]               init_cnt_r;
  amode_e                                   mode_r;
  logic                                     dir_r;
  logic        [ WORD_AW-1:0]               base_r;
  logic        [ WORD_AW-1:0]               lo_r;
  logic        [ WORD_AW-1:0]               hi_r;
  logic        [  STEP_W-1:0]               step_r;
  logic        [  ELEM_W-1:0]               count_r;
  logic        [GROUP_CW-1:0]               k_r;
  logic                                     crun_r;
  logic        [ WORD_AW-1:0]               cur_r;
  logic        [   WORD_AW:0]               run_r;
  logic        [  ELEM_W-1:0]               ce_r;
  logic        [  ELEM_W-1:0]               left_r;
  acc_w_t                                   seed_r;
  acc_w_t                                   step1_r;
  acc_w_t                                   step4_r;
  logic        [GROUP_CW-1:0]               last_k_r;
  logic                                     arg_bad_r;
  logic        [   WORD_AW:0]               len_r;
  offset_t                                  lo_off_r;
  offset_t                                  hi_off_r;
  logic        [  ELEM_W-1:0]               tab_room_r;
  logic        [  ELEM_W-1:0]               rev_mask_r;
  logic        [         3:0]               rev_shift_r;
  logic        [  ELEM_W-1:0]               fft_mask_r;
  acc_w_t      [NUM_LANE-1:0]               acc_r;
  logic        [NUM_LANE-1:0][   IDX_W-1:0] idx_r;
  logic        [NUM_LANE-1:0]               idx_got_r;

  // Current group
  logic                                     grp_valid_r;
  logic                                     grp_table_r;
  logic        [NUM_LANE-1:0]               grp_pend_r;
  logic        [NUM_LANE-1:0][ WORD_AW-1:0] grp_addr_r;
  logic        [NUM_LANE-1:0][         1:0] grp_sub_r;
  logic        [NUM_LANE-1:0][NUM_LANE-1:0] grp_clash_r;
  logic        [NUM_LANE-1:0][         1:0] grp_elane_r;
  logic        [NUM_LANE-1:0]               grp_off_r;
  logic                                     grp_adv_r;
  logic                                     grp_final_r;
  logic                                     grp_has_b_r;
  logic        [NUM_LANE-1:0]               grp_need_r;

  // ===========================================================================
  // Load decode
  // ===========================================================================

  logic        [  ELEM_W-1:0]               ld_count;
  logic        [  ELEM_W-3:0]               ld_last_row;
  logic        [GROUP_CW-1:0]               ld_last_k;
  logic        [   WORD_AW:0]               ld_len;
  logic        [ WORD_AW-1:0]               ld_circ_off;
  logic signed [  STEP_W+2:0]               ld_step4;
  logic        [  STEP_W+2:0]               ld_step4_abs;
  logic                                     ld_arg_bad;
  logic                                     ld_crun;
  logic        [ WORD_AW-1:0]               ld_base_eff;
  logic        [  ELEM_W-1:0]               ld_rev_mask;
  logic        [         3:0]               ld_rev_shift;

  always_comb begin
    ld_count = (i_cmd.desc.count == '0) ? ELEM_W'(BANK_WORDS) : ELEM_W'(i_cmd.desc.count);

    // The rest is worked out in the SETUP cycle from the registered descriptor
    ld_last_row = (ELEM_W - 2)'((ELEM_W'(base_r) + count_r - ELEM_W'(1)) >> 2);
    if (mode_r == AM_LINEAR) begin
      ld_last_k = ld_last_row - GROUP_CW'(base_r[WORD_AW-1:2]);
    end else begin
      ld_last_k = GROUP_CW'((count_r - ELEM_W'(1)) >> 2);
    end
    ld_len       = {1'b0, hi_r - lo_r} + (WORD_AW + 1)'(1);
    ld_circ_off  = base_r - lo_r;
    ld_crun      = (mode_r == AM_CIRC) && (step_r == STEP_W'(1));
    ld_step4     = (STEP_W + 3)'(signed'(step_r)) <<< 2;
    ld_step4_abs = ld_step4[STEP_W+2] ? -ld_step4 : ld_step4;
    case (mode_r)
      AM_CIRC:
      ld_arg_bad = ({1'b0, ld_circ_off} >= ld_len) || (ld_step4_abs > (STEP_W + 3)'(ld_len));
      AM_BITREV: ld_arg_bad = (step_r[3:0] == 4'd0) || (step_r[3:0] > 4'd10);
      AM_DIGITREV: ld_arg_bad = (step_r[2:0] == 3'd0) || (step_r[2:0] > 3'd5);
      AM_FFT:
      ld_arg_bad = (step_r[2:0] == 3'd0) || (step_r[2:0] > 3'd5) || (step_r[5:3] >= step_r[2:0]);
      AM_LINEAR, AM_STRIDED, AM_INDIRECT: ld_arg_bad = 1'b0;
      default: ld_arg_bad = 1'b1;
    endcase

    // Bounds are checked on the offset from this base, beside the address add
    case (mode_r)
      AM_LINEAR:  ld_base_eff = {base_r[WORD_AW-1:2], 2'b00};
      AM_STRIDED: ld_base_eff = '0;
      default:    ld_base_eff = base_r;
    endcase

    if (mode_r == AM_BITREV) begin
      ld_rev_mask  = (12'd1 << step_r[3:0]) - 12'd1;
      ld_rev_shift = 4'd10 - step_r[3:0];
    end else begin
      ld_rev_mask  = (12'd1 << (2 * step_r[2:0])) - 12'd1;
      ld_rev_shift = 4'd10 - 4'(2 * step_r[2:0]);
    end
  end

  // ===========================================================================
  // Group address computation
  // ===========================================================================

  logic signed [  STEP_W-1:0]      step_s;
  acc_w_t                          step4;
  logic        [         1:0]      lin_r;
  logic        [NUM_LANE-1:0]      cg_valid;
  offset_t     [NUM_LANE-1:0]      cg_addr;
  offset_t     [NUM_LANE-1:0]      cg_offset;
  logic        [NUM_LANE-1:0][1:0] cg_elane;
  logic        [NUM_LANE-1:0]      cg_off;
  logic        [NUM_LANE-1:0]      cg_bad;
  logic                            cg_fault;
  logic                            cg_table;

  assign step_s = signed'(step_r);
  assign step4 = acc_w_t'(step_s) <<< 2;
  assign lin_r = base_r[1:0];

  // Next group is a table group when indirect mode has not read its indices yet
  assign cg_table = (mode_r == AM_INDIRECT) && (state_r != ST_TWAIT);

  // Circular with unit step runs like a linear stream. It takes one aligned
  // group per cycle, cut at the window end and at the last element, and the
  // lane tags follow the element count across every wrap.
  logic [       2:0] cr_n;
  logic [ELEM_W-1:0] cr_left;
  logic              cr_adv;
  logic              cr_final;
  logic              cr_wrap;

  // The elements left are kept in a register, and the beat of element ce_r
  // is ce_r div 4, so a group advances the beat when it reaches lane 3
  always_comb begin
    cr_left = left_r;
    cr_n    = 3'd4 - 3'(cur_r[1:0]);
    if ({1'b0, run_r} < 12'(cr_n)) cr_n = 3'(run_r);
    if (cr_left < ELEM_W'(cr_n)) cr_n = 3'(cr_left);
    cr_adv   = ({1'b0, ce_r[1:0]} + cr_n) >= 3'd4;
    cr_final = (ELEM_W'(cr_n) == cr_left);
    cr_wrap  = ({1'b0, run_r} == 12'(cr_n));
  end

  always_comb begin
    for (int j = 0; j < NUM_LANE; j++) begin
      logic signed [ ELEM_W+1:0] e_lin;
      logic        [ ELEM_W-1:0] e;
      logic        [        9:0] rv;
      logic        [ ELEM_W-1:0] b;
      logic        [ ELEM_W-1:0] g;
      logic        [        2:0] p;
      logic        [ ELEM_W-1:0] elem;
      logic        [ ELEM_W-1:0] high;
      logic        [WORD_AW-1:0] circ;
      e            = {k_r, 2'(j)};
      e_lin        = signed'({2'b00, e}) - (ELEM_W + 2)'(lin_r);
      cg_elane[j]  = 2'(j);
      cg_off[j]    = 1'b0;
      cg_valid[j]  = (e < count_r);
      cg_addr[j]   = '0;
      cg_offset[j] = '0;
      rv           = '0;
      b            = '0;
      g            = '0;
      high         = '0;
      circ         = '0;
      p            = step_r[5:3];
      case (mode_r)
        AM_LINEAR: begin
          cg_valid[j]  = (e_lin >= 0) && (e_lin < signed'({2'b00, count_r}));
          cg_offset[j] = offset_t'(e);
          cg_addr[j]   = offset_t'({k_r + GROUP_CW'(base_r[WORD_AW-1:2]), 2'(j)});
          cg_elane[j]  = 2'(j) - lin_r;
          cg_off[j]    = (k_r != '0) && (lin_r != 2'd0) && (2'(j) >= lin_r);
        end
        AM_STRIDED: begin
          cg_offset[j] = offset_t'(acc_r[j]);
          cg_addr[j]   = offset_t'(acc_r[j]);
        end
        AM_CIRC: begin
          circ       = lo_r + acc_r[j][WORD_AW-1:0];
          cg_addr[j] = offset_t'(circ);
        end
        AM_INDIRECT: begin
          if (cg_table) begin
            cg_offset[j] = offset_t'(e);
            cg_addr[j]   = offset_t'(step_r[WORD_AW-1:0]) + offset_t'(e);
          end else begin
            cg_offset[j] = offset_t'(idx_r[j]);
            cg_addr[j]   = offset_t'(base_r) + offset_t'(idx_r[j]);
          end
        end
        AM_BITREV: begin
          high         = e & ~rev_mask_r;
          rv           = rev10(10'(e & rev_mask_r)) >> rev_shift_r;
          high         = high | ELEM_W'(rv);
          cg_offset[j] = offset_t'(high);
          cg_addr[j]   = offset_t'(base_r) + cg_offset[j];
        end
        AM_DIGITREV: begin
          high         = e & ~rev_mask_r;
          rv           = drev5(10'(e & rev_mask_r)) >> rev_shift_r;
          high         = high | ELEM_W'(rv);
          cg_offset[j] = offset_t'(high);
          cg_addr[j]   = offset_t'(base_r) + cg_offset[j];
        end
        AM_FFT: begin
          b = e >> 2;
          g = ((b >> (2 * p)) << (2 * (p + 3'd1))) | (ELEM_W'(j) << (2 * p)) | (b & fft_mask_r);
          if (step_r[6]) begin
            rv = drev5(10'(g & rev_mask_r)) >> rev_shift_r;
            g  = (g & ~rev_mask_r) | ELEM_W'(rv);
          end
          cg_offset[j] = offset_t'(g);
          cg_addr[j]   = offset_t'(base_r) + cg_offset[j];
        end
        default: ;
      endcase

      elem = ce_r + ELEM_W'(2'(j) - cur_r[1:0]);
      if (crun_r) begin
        cg_valid[j] = (2'(j) >= cur_r[1:0]) && (3'(j) < 3'(cur_r[1:0]) + cr_n);
        cg_addr[j]  = offset_t'({cur_r[WORD_AW-1:2], 2'(j)});
        cg_elane[j] = elem[1:0];
        cg_off[j]   = (elem[ELEM_W-1:2] != ce_r[ELEM_W-1:2]);
      end

      // Bounds check on the offset, the bank alone for index table reads.
      // The window and bank limits were moved to the offset in SETUP, so the
      // compare does not wait for the address add.
      if (mode_r == AM_CIRC) begin
        cg_bad[j] = 1'b0;
      end else if (cg_table) begin
        cg_bad[j] = (cg_offset[j] > offset_t'(tab_room_r));
      end else begin
        cg_bad[j] = (cg_offset[j] < lo_off_r) || (cg_offset[j] > hi_off_r);
      end
    end
    cg_fault = arg_bad_r || |(cg_valid & cg_bad);
  end

  logic [NUM_LANE-1:0][1:0] cg_sub;

  always_comb begin
    for (int j = 0; j < NUM_LANE; j++) cg_sub[j] = sub_of(WORD_AW'(cg_addr[j]));
  end

  // ===========================================================================
  // Offered access, the longest lane-order run in distinct sub-banks
  // ===========================================================================

  logic [NUM_LANE-1:0] take;
  logic                grp_done;
  logic                grp_free;
  logic                more;
  logic                can_offer;

  // Lane pairs that share a sub-bank are compared when the group loads, so
  // the issued run and the group-done term are flat decodes of registers.
  // Before the first pending lane that meets an earlier pending lane in its
  // sub-bank, every pending lane is taken, which is the lane-order run.
  logic [NUM_LANE-1:0] clash;
  logic                take_all;

  always_comb begin
    logic stop;
    for (int j = 0; j < NUM_LANE; j++) begin
      clash[j] = 1'b0;
      for (int i = 0; i < j; i++) clash[j] |= grp_pend_r[i] && grp_clash_r[j][i];
      clash[j] = clash[j] && grp_pend_r[j];
    end
    stop = 1'b0;
    for (int j = 0; j < NUM_LANE; j++) begin
      stop    = stop || clash[j];
      take[j] = grp_pend_r[j] && !stop;
    end
  end

  assign take_all  = (clash == '0);

  assign can_offer = grp_valid_r && (state_r == ST_RUN);
  assign grp_done  = can_offer && i_go && take_all;
  assign grp_free  = !grp_valid_r || grp_done;
  assign more      = crun_r ? (left_r != '0) : (k_r <= last_k_r);

  always_comb begin
    o_acc           = '0;
    o_acc.valid     = can_offer;
    o_acc.table_rd  = grp_table_r;
    o_acc.dir       = dir_r;
    o_acc.lanes     = take;
    o_acc.addr      = grp_addr_r;
    o_acc.sub       = grp_sub_r;
    o_acc.elane     = grp_elane_r;
    o_acc.off       = grp_off_r;
    o_acc.adv       = take_all && grp_adv_r;
    o_acc.final_acc = take_all && grp_final_r;
    o_acc.flush_b   = take_all && grp_final_r && grp_has_b_r;
    o_acc.need_b    = |(take & grp_off_r);
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  logic                load_group;
  logic                idx_complete;
  logic [NUM_LANE-1:0] idx_got_nxt;

  // The data group waits one cycle after the last index word, so its address
  // add starts from a register and not from the RAM output
  assign idx_got_nxt  = idx_got_r | i_tab_valid;
  assign idx_complete = &(idx_got_r | ~grp_need_r);

  always_comb begin
    load_group = 1'b0;
    case (state_r)
      ST_RUN:
      load_group = grp_free && more && !(mode_r == AM_INDIRECT && grp_valid_r && grp_table_r);
      ST_TWAIT: load_group = idx_complete;
      default: load_group = 1'b0;
    endcase
  end

  // Circular step with its wrap, as three parallel adds and a select. The
  // sums with the window length added and taken away are set up in the first
  // INIT cycle, so no add follows another.
  acc_w_t st1_p_r;
  acc_w_t st1_m_r;
  acc_w_t st4_p_r;
  acc_w_t st4_m_r;

  function automatic acc_w_t circ_next(input acc_w_t x, input acc_w_t d, input acc_w_t d_p,
                                       input acc_w_t d_m);
    acc_w_t sum;
    acc_w_t sum_p;
    acc_w_t sum_m;
    sum   = x + d;
    sum_p = x + d_p;
    sum_m = x + d_m;
    if (sum < 0) return sum_p;
    if (sum_m >= 0) return sum_m;
    return sum;
  endfunction

  // Lane accumulators start from the lane before, kept in seed_r, so the INIT
  // add takes no lane select
  acc_w_t seed_next;

  assign seed_next = (mode_r == AM_CIRC) ? circ_next(
      seed_r, step1_r, st1_p_r, st1_m_r
  ) : seed_r + step1_r;

  // Next state without the load and flush, which take the state register
  // last, so the issue decode of a fast start reaches only these bits
  state_e state_nxt;

  always_comb begin
    state_nxt = state_r;
    if (state_r == ST_SETUP) begin
      state_nxt = ((mode_r == AM_STRIDED || mode_r == AM_CIRC) && !ld_crun) ? ST_INIT : ST_RUN;
    end
    if (state_r == ST_INIT && init_cnt_r == 2'd3) state_nxt = ST_RUN;

    // After an indirect table group, wait for its index words
    if (state_r == ST_RUN && grp_done && grp_table_r) state_nxt = ST_TWAIT;

    if (load_group) begin
      if (cg_fault) state_nxt = ST_FAULT;
      else if (state_r == ST_TWAIT) state_nxt = ST_RUN;
    end else if (state_r == ST_RUN && grp_free && !more && !grp_table_r) begin
      state_nxt = ST_DONE;
    end
  end

  // The group flags start again in SETUP, and a flush leaves them to the
  // next load, because the generator offers nothing outside RUN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      grp_valid_r <= 1'b0;
      grp_pend_r  <= '0;
      idx_got_r   <= '0;
      init_cnt_r  <= '0;
    end else begin
      if (i_cmd.flush) state_r <= ST_IDLE;
      else if (i_cmd.load) state_r <= ST_SETUP;
      else state_r <= state_nxt;

      if (state_r == ST_SETUP) begin
        init_cnt_r  <= 2'd0;
        grp_valid_r <= 1'b0;
      end

      // Step sums first, then one accumulator lane per cycle
      if (state_r == ST_INIT) init_cnt_r <= init_cnt_r + 2'd1;

      // Lanes issued
      if (can_offer && i_go) begin
        grp_pend_r <= grp_pend_r & ~take;
        if (grp_done) grp_valid_r <= 1'b0;
      end

      // Words of an earlier part of a split table group can return before
      // the last part is issued
      idx_got_r <= idx_got_nxt;

      if (load_group) begin
        if (cg_fault) begin
          grp_valid_r <= 1'b0;
          grp_pend_r  <= '0;
        end else begin
          grp_valid_r <= 1'b1;
          grp_pend_r  <= cg_valid;
          if (cg_table) idx_got_r <= '0;
        end
      end
    end
  end

  // Descriptor registers hold data only and need no reset. While the
  // generator is idle they take every offered descriptor, so a fast start,
  // which always finds the generator idle, does not reach their enable.
  always_ff @(posedge i_clk) begin
    if (i_cmd.queued || (state_r == ST_IDLE)) begin
      mode_r  <= i_cmd.desc.mode;
      dir_r   <= i_cmd.desc.dir;
      base_r  <= i_cmd.desc.base;
      lo_r    <= i_cmd.desc.lo;
      hi_r    <= i_cmd.desc.hi;
      step_r  <= i_cmd.desc.step;
      count_r <= ld_count;
    end
  end

  // Group and accumulator registers take no load or flush. A load is
  // followed by SETUP, which sets every one of them again, and a flush
  // leaves the generator idle until the next load.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      last_k_r    <= ld_last_k;
      arg_bad_r   <= ld_arg_bad;
      len_r       <= ld_len;
      lo_off_r    <= offset_t'(lo_r) - offset_t'(ld_base_eff);
      hi_off_r    <= offset_t'(hi_r) - offset_t'(ld_base_eff);
      tab_room_r  <= ELEM_W'(BANK_WORDS - 1) - ELEM_W'(step_r[WORD_AW-1:0]);
      rev_mask_r  <= ld_rev_mask;
      rev_shift_r <= ld_rev_shift;
      fft_mask_r  <= (12'd1 << (2 * step_r[5:3])) - 12'd1;
      k_r         <= '0;
      crun_r      <= ld_crun;
      cur_r       <= base_r;
      run_r       <= {1'b0, hi_r - base_r} + (WORD_AW + 1)'(1);
      ce_r        <= '0;
      left_r      <= count_r;
      step1_r     <= acc_w_t'(step_s);
      step4_r     <= step4;
      seed_r      <= (mode_r == AM_CIRC) ? acc_w_t'(ld_circ_off) : acc_w_t'(base_r);
      for (int j = 0; j < NUM_LANE; j++) begin
        acc_r[j] <= (mode_r == AM_CIRC) ? acc_w_t'(ld_circ_off) : acc_w_t'(base_r);
      end
    end else begin
      if (state_r == ST_INIT && init_cnt_r == 2'd0) begin
        st1_p_r <= acc_w_t'(step_s) + acc_w_t'(len_r);
        st1_m_r <= acc_w_t'(step_s) - acc_w_t'(len_r);
        st4_p_r <= step4 + acc_w_t'(len_r);
        st4_m_r <= step4 - acc_w_t'(len_r);
      end else if (state_r == ST_INIT) begin
        seed_r            <= seed_next;
        acc_r[init_cnt_r] <= seed_next;
      end

      if (load_group) begin
        grp_table_r <= cg_table;
        grp_addr_r  <= '0;
        for (int j = 0; j < NUM_LANE; j++) begin
          grp_addr_r[j]  <= WORD_AW'(cg_addr[j]);
          grp_sub_r[j]   <= cg_sub[j];
          grp_elane_r[j] <= cg_elane[j];
          for (int i = 0; i < NUM_LANE; i++) grp_clash_r[j][i] <= (cg_sub[i] == cg_sub[j]);
        end
        grp_off_r <= cg_off;
        grp_need_r <= cg_table ? cg_valid : '0;
        grp_adv_r <= crun_r ? cr_adv :
            !cg_table && ((mode_r != AM_LINEAR) || (k_r != '0) || (lin_r == 2'd0));
        grp_final_r <= crun_r ? cr_final : !cg_table && (k_r == last_k_r);

        if (crun_r) begin
          cur_r  <= cr_wrap ? lo_r : cur_r + WORD_AW'(cr_n);
          run_r  <= cr_wrap ? len_r : run_r - (WORD_AW + 1)'(cr_n);
          ce_r   <= ce_r + ELEM_W'(cr_n);
          left_r <= left_r - ELEM_W'(cr_n);
        end
        grp_has_b_r <= |(cg_valid & cg_off);

        // Step to the next group, except after a table group
        if (!cg_table) begin
          k_r <= k_r + GROUP_CW'(1);
          for (int j = 0; j < NUM_LANE; j++) begin
            if (mode_r == AM_CIRC) acc_r[j] <= circ_next(acc_r[j], step4_r, st4_p_r, st4_m_r);
            else acc_r[j] <= acc_r[j] + step4_r;
          end
        end
      end

      // Index words of the table group
      for (int j = 0; j < NUM_LANE; j++) begin
        if (i_tab_valid[j]) idx_r[j] <= i_tab_data[j];
      end
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign o_busy  = (state_r == ST_SETUP) || (state_r == ST_INIT) || (state_r == ST_RUN) ||
                   (state_r == ST_TWAIT);
  assign o_fault = (state_r == ST_FAULT);
  assign o_dir = dir_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc.valid |-> (o_acc.lanes & ~grp_pend_r) == '0);
  a_take_some :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc.valid |-> o_acc.lanes != '0);
  a_fast_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.load && !i_cmd.queued |-> state_r == ST_IDLE);
  a_load_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cmd.load && i_cmd.flush));
`endif

endmodule
