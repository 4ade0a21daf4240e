// =============================================================================
// ak_ctl_ctx.sv : per-context controller state
// =============================================================================

module ak_ctl_ctx
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Restart
    input logic [NUM_CTX-1:0]           i_restart,
    input logic [NUM_CTX-1:0][XLEN-1:0] i_restart_pc,

    // Resume address of a leaving context
    input logic             i_leave,
    input logic [CTX_W-1:0] i_leave_ctx,
    input logic [ XLEN-1:0] i_leave_pc,

    // Loop setup from EX
    input logic             i_loop_set,
    input logic [CTX_W-1:0] i_loop_ctx,
    input logic             i_loop_level,
    input logic [ XLEN-1:0] i_loop_start,
    input logic [ XLEN-1:0] i_loop_end,
    input logic [ XLEN-1:0] i_loop_count,

    // Back edge taken in ID, and back edges of squashed instructions
    input logic             i_back,
    input logic [CTX_W-1:0] i_back_ctx,
    input logic             i_back_level,
    input logic             i_undo_ex,
    input logic [CTX_W-1:0] i_undo_ex_ctx,
    input logic             i_undo_ex_level,
    input logic             i_undo_mem,
    input logic [CTX_W-1:0] i_undo_mem_ctx,
    input logic             i_undo_mem_level,

    // Descriptor and parameter writes
    input logic             i_desc_we,
    input logic             i_param_we,
    input logic [CTX_W-1:0] i_setup_ctx,
    input logic [      1:0] i_setup_index,
    input logic [ XLEN-1:0] i_setup_word0,
    input logic [     27:0] i_setup_word1,

    // Result slots
    input logic              i_cpl_valid,
    input cpl_t              i_cpl,
    input logic              i_slot_clear,
    input logic [ CTX_W-1:0] i_slot_clear_ctx,
    input logic [SLOT_W-1:0] i_slot_clear_index,

    // Fault record
    input logic                   i_fault,
    input logic       [CTX_W-1:0] i_fault_ctx,
    input fault_rec_t             i_fault_rec,

    // Retired count
    input logic             i_count_up,
    input logic [CTX_W-1:0] i_count_up_ctx,
    input logic             i_count_down,
    input logic [CTX_W-1:0] i_count_down_ctx,

    // Breakpoint skip
    input logic             i_skip_set,
    input logic             i_skip_clear,
    input logic [CTX_W-1:0] i_skip_ctx,

    // State
    output logic       [NUM_CTX-1:0][     XLEN-1:0]                     o_pc_save,
    output logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           o_loop_start,
    output logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           o_loop_end,
    output logic       [NUM_CTX-1:0][ NUM_LOOP-1:0]                     o_loop_more,
    output sdesc_t     [NUM_CTX-1:0][ NUM_DESC-1:0]                     o_desc,
    output logic       [NUM_CTX-1:0][NUM_PARAM-1:0][XLEN-1:0]           o_param,
    output logic       [NUM_CTX-1:0][ NUM_SLOT-1:0][     2:0][XLEN-1:0] o_slot,
    output fault_rec_t [NUM_CTX-1:0]                                    o_fault_rec,
    output logic       [NUM_CTX-1:0][         63:0]                     o_instret,
    output logic       [NUM_CTX-1:0]                                    o_bp_skip
);

  logic       [NUM_CTX-1:0][     XLEN-1:0]                     pc_save_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           loop_start_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           loop_end_r;
  logic       [NUM_CTX-1:0][ NUM_LOOP-1:0][XLEN-1:0]           loop_count_r;
  sdesc_t     [NUM_CTX-1:0][ NUM_DESC-1:0]                     desc_r;
  logic       [NUM_CTX-1:0][NUM_PARAM-1:0][XLEN-1:0]           param_r;
  logic       [NUM_CTX-1:0][ NUM_SLOT-1:0][     2:0][XLEN-1:0] slot_r;
  fault_rec_t [NUM_CTX-1:0]                                    fault_r;
  logic       [NUM_CTX-1:0][         63:0]                     instret_r;
  logic       [NUM_CTX-1:0]                                    bp_skip_r;

  function automatic logic hits(logic valid, logic [CTX_W-1:0] ctx, logic [CTX_W-1:0] c);
    return valid && ctx == c;
  endfunction

  // Retired count event of the previous cycle, decoded per context
  logic [NUM_CTX-1:0]       count_hit_r;
  logic [NUM_CTX-1:0]       count_down_r;
  logic [NUM_CTX-1:0][63:0] instret_up_r;
  logic [NUM_CTX-1:0][63:0] instret_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_hit_r  <= '0;
      count_down_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        count_hit_r[c]  <= i_count_up ? i_count_up_ctx == CTX_W'(c) :
                                        i_count_down && i_count_down_ctx == CTX_W'(c);
        count_down_r[c] <= !i_count_up;
      end
    end
  end

  // Loop count steps. The back edge and the undo of squashed back edges are
  // decided late in the cycle, so each count's step is decoded then,
  // registered beside it and applied one cycle later. The stepped values of
  // every count are kept in registers, so the step only selects. A back edge
  // still pending is taken into account by the compare that decides the
  // next one. An undo comes from a squash that takes its context off the
  // controller, and that context's counts are not read again before it is
  // fetched anew.
  loop_step_e [NUM_CTX-1:0][NUM_LOOP-1:0]           loop_step_r;
  logic       [NUM_CTX-1:0][NUM_LOOP-1:0]           loop_back_r;
  logic       [NUM_CTX-1:0][NUM_LOOP-1:0][XLEN-1:0] loop_less_r;
  logic       [NUM_CTX-1:0][NUM_LOOP-1:0][XLEN-1:0] loop_more_r;
  logic       [NUM_CTX-1:0][NUM_LOOP-1:0][XLEN-1:0] loop_most_r;
  logic       [NUM_CTX-1:0][NUM_LOOP-1:0]           loop_stale_r;

  // A loop setup or restart in the cycle of the back edge overwrites it
  logic                                             back_kept;

  assign back_kept = i_back && !i_restart[i_back_ctx] && !(hits(
      i_loop_set, i_loop_ctx, i_back_ctx
  ) && i_loop_level == i_back_level);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_step_r <= '0;
      loop_back_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int l = 0; l < NUM_LOOP; l++) begin
          logic       down;
          logic [1:0] up;
          down = hits(back_kept, i_back_ctx, CTX_W'(c)) && i_back_level == 1'(l);
          up = 2'(hits(i_undo_ex, i_undo_ex_ctx, CTX_W'(c)) && i_undo_ex_level == 1'(l)) +
              2'(hits(i_undo_mem, i_undo_mem_ctx, CTX_W'(c)) && i_undo_mem_level == 1'(l));
          case ({
            down, up
          })
            3'b100:  loop_step_r[c][l] <= STEP_DOWN;
            3'b001:  loop_step_r[c][l] <= STEP_UP1;
            3'b010:  loop_step_r[c][l] <= STEP_UP2;
            3'b110:  loop_step_r[c][l] <= STEP_UP1;
            default: loop_step_r[c][l] <= STEP_KEEP;
          endcase
          loop_back_r[c][l] <= down;
        end
      end
    end
  end

  // a back edge is taken while the count is above one
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int l = 0; l < NUM_LOOP; l++) begin
        o_loop_more[c][l] = loop_back_r[c][l] ? loop_count_r[c][l] > XLEN'(2'd2) :
            loop_count_r[c][l] > XLEN'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pc_save_r      <= '0;
      loop_start_r   <= '0;
      loop_end_r     <= '0;
      loop_count_r   <= '0;
      desc_r         <= '0;
      param_r        <= '0;
      slot_r         <= '0;
      fault_r        <= '0;
      loop_less_r    <= '1;
      loop_more_r    <= {(NUM_CTX * NUM_LOOP) {XLEN'(1'b1)}};
      loop_most_r    <= {(NUM_CTX * NUM_LOOP) {XLEN'(2'd2)}};
      loop_stale_r   <= '0;
      instret_r      <= '0;
      instret_up_r   <= {NUM_CTX{64'd1}};
      instret_down_r <= '1;
      bp_skip_r      <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        // Resume address
        if (i_restart[c]) begin
          pc_save_r[c] <= i_restart_pc[c];
        end else if (hits(i_leave, i_leave_ctx, CTX_W'(c))) begin
          pc_save_r[c] <= i_leave_pc;
        end

        // Loops
        for (int l = 0; l < NUM_LOOP; l++) begin
          if (i_restart[c]) begin
            loop_start_r[c][l] <= '0;
            loop_end_r[c][l]   <= '0;
            loop_count_r[c][l] <= '0;
            loop_less_r[c][l]  <= '1;
            loop_more_r[c][l]  <= XLEN'(1'b1);
            loop_most_r[c][l]  <= XLEN'(2'd2);
            loop_stale_r[c][l] <= 1'b0;
          end else begin
            // Stepped values, kept off the setup enable. After a setup or an
            // increment they are formed again in the next cycle, in which no
            // step can come.
            if (loop_step_r[c][l] == STEP_DOWN) begin
              loop_less_r[c][l] <= loop_less_r[c][l] - 1'b1;
              loop_more_r[c][l] <= loop_count_r[c][l];
              loop_most_r[c][l] <= loop_more_r[c][l];
            end else if (loop_step_r[c][l] == STEP_KEEP && loop_stale_r[c][l]) begin
              loop_less_r[c][l] <= loop_count_r[c][l] - 1'b1;
              loop_more_r[c][l] <= loop_count_r[c][l] + 1'b1;
              loop_most_r[c][l] <= loop_count_r[c][l] + XLEN'(2'd2);
            end

            // Count, a setup wins over a step
            if (hits(i_loop_set, i_loop_ctx, CTX_W'(c)) && i_loop_level == 1'(l)) begin
              loop_start_r[c][l] <= i_loop_start;
              loop_end_r[c][l]   <= i_loop_end;
              loop_count_r[c][l] <= i_loop_count;
              loop_stale_r[c][l] <= 1'b1;
            end else begin
              case (loop_step_r[c][l])
                STEP_DOWN: loop_count_r[c][l] <= loop_less_r[c][l];
                STEP_UP1:  loop_count_r[c][l] <= loop_more_r[c][l];
                STEP_UP2:  loop_count_r[c][l] <= loop_most_r[c][l];
                default:   ;
              endcase
              loop_stale_r[c][l] <= loop_step_r[c][l] == STEP_UP1 || loop_step_r[c][l] == STEP_UP2;
            end
          end
        end

        // Descriptors and parameters
        for (int d = 0; d < NUM_DESC; d++) begin
          if (i_restart[c]) begin
            desc_r[c][d]  <= '0;
            param_r[c][d] <= '0;
          end else if (i_setup_ctx == CTX_W'(c) && i_setup_index == 2'(d)) begin
            if (i_desc_we) desc_r[c][d] <= sdesc_t'({i_setup_word1, i_setup_word0});
            if (i_param_we) param_r[c][d] <= i_setup_word0;
          end
        end

        // Result slots, a completion wins over a clear
        for (int s = 0; s < NUM_SLOT; s++) begin
          if (i_restart[c]) begin
            slot_r[c][s] <= '0;
          end else if (hits(i_cpl_valid, i_cpl.ctx, CTX_W'(c)) && i_cpl.slot == SLOT_W'(s)) begin
            slot_r[c][s][0] <= {1'b1, 24'h0, i_cpl.status, 1'b0, i_cpl.unit};
            slot_r[c][s][1] <= i_cpl.result[0];
            slot_r[c][s][2] <= i_cpl.result[1];
          end else if (hits(
                  i_slot_clear, i_slot_clear_ctx, CTX_W'(c)
              ) && i_slot_clear_index == SLOT_W'(s)) begin
            slot_r[c][s][0][31] <= 1'b0;
          end
        end

        // Fault record, kept across restart
        if (hits(i_fault, i_fault_ctx, CTX_W'(c))) fault_r[c] <= i_fault_rec;

        // Retired count, one cycle after the event
        if (i_restart[c]) begin
          instret_r[c]      <= '0;
          instret_up_r[c]   <= 64'd1;
          instret_down_r[c] <= '1;
        end else if (count_hit_r[c]) begin
          // Each neighbour steps from its own register, so no adder waits
          // for the direction
          instret_r[c]      <= count_down_r[c] ? instret_down_r[c] : instret_up_r[c];
          instret_up_r[c]   <= count_down_r[c] ? instret_r[c] : instret_up_r[c] + 64'd1;
          instret_down_r[c] <= count_down_r[c] ? instret_down_r[c] - 64'd1 : instret_r[c];
        end

        // Breakpoint skip
        if (i_restart[c]) begin
          bp_skip_r[c] <= 1'b0;
        end else if (hits(i_skip_set, i_skip_ctx, CTX_W'(c))) begin
          bp_skip_r[c] <= 1'b1;
        end else if (hits(i_skip_clear, i_skip_ctx, CTX_W'(c))) begin
          bp_skip_r[c] <= 1'b0;
        end
      end
    end
  end

  // The scheduler drops completions of old epochs before they get here
  logic unused_cpl_tag;

  assign unused_cpl_tag = ^{i_cpl.group, i_cpl.epoch};

  assign o_pc_save      = pc_save_r;
  assign o_loop_start   = loop_start_r;
  assign o_loop_end     = loop_end_r;
  assign o_desc         = desc_r;
  assign o_param        = param_r;
  assign o_slot         = slot_r;
  assign o_fault_rec    = fault_r;
  // A count is applied in the cycle after its event, so that the event does
  // not reach the 64-bit adder. A read in that cycle sees the new value.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_instret[c] = !count_hit_r[c] ? instret_r[c] :
                     count_down_r[c] ? instret_down_r[c] : instret_up_r[c];
    end
  end
  assign o_bp_skip = bp_skip_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_count_up && i_count_down));
  a_setup_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_desc_we && i_param_we));

  // The stepped values are formed again before any step can use them
  for (genvar gc = 0; gc < NUM_CTX; gc++) begin : g_loop_check
    for (genvar gl = 0; gl < NUM_LOOP; gl++) begin : g_level
      a_step_fresh :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        loop_stale_r[gc][gl] |-> loop_step_r[gc][gl] == STEP_KEEP || i_restart[gc]);
      a_less :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !loop_stale_r[gc][gl] |-> loop_less_r[gc][gl] == loop_count_r[gc][gl] - 1'b1 &&
            loop_most_r[gc][gl] == loop_count_r[gc][gl] + XLEN'(2'd2));
    end
  end

endmodule
