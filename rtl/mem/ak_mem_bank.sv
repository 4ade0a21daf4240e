// =============================================================================
// ak_mem_bank.sv : one data bank with generator, sub-banks and FIFO
// =============================================================================

module ak_mem_bank
  import ak_pkg::*;
  import ak_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Connection control
    input bank_cmd_t i_cmd,

    // Side paths
    input  side_t [NUM_SUB-1:0] i_cap,
    input  logic                i_cap_busy,
    input  side_t               i_scl,
    output logic                o_scl_grant,
    output logic                o_scl_rvalid,
    output logic  [CWORD_W-1:0] o_scl_rdata,

    // Write beats from the crossbar
    input  logic  i_wbeat_valid,
    input  beat_t i_wbeat,
    output logic  o_wr_ready,

    // Read beats to the crossbar
    output logic  o_rd_valid,
    output beat_t o_rd_beat,
    input  logic  i_rd_pop,

    // Status
    output logic o_idle,
    output logic o_fault,
    output logic o_wr_last
);

  // ===========================================================================
  // Generator
  // ===========================================================================

  acc_t                           acc;
  logic                           go;
  logic                           go_open;
  logic [NUM_LANE-1:0]            tab_valid;
  logic [NUM_LANE-1:0][IDX_W-1:0] tab_data;
  logic                           gen_busy;
  logic                           gen_fault;
  logic                           gen_dir;
  logic                           restart;

  // A fast start finds the bank drained, so only a load from a port and a
  // flush restart the pipeline
  assign restart = i_cmd.queued || i_cmd.flush;

  ak_mem_agen u_agen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd      (i_cmd),
      .o_acc      (acc),
      .i_go       (go_open),
      .i_tab_valid(tab_valid),
      .i_tab_data (tab_data),
      .o_busy     (gen_busy),
      .o_fault    (gen_fault),
      .o_dir      (gen_dir)
  );

  // ===========================================================================
  // Beat FIFO (read output or write input, by the stream direction)
  // ===========================================================================

  beat_t [FIFO_DEPTH-1:0] fifo_r;
  logic  [   FIFO_AW-1:0] rd_ptr_r;
  logic  [   FIFO_AW-1:0] wr_ptr_r;
  logic  [   FIFO_CW-1:0] count_r;
  logic                   push;
  beat_t                  push_beat;
  logic  [           1:0] pop_n;
  beat_t                  head0;
  beat_t                  head1;

  assign head0 = fifo_r[rd_ptr_r];
  assign head1 = fifo_r[rd_ptr_r+FIFO_AW'(1)];

  logic unused_head;
  assign unused_head = head1.last;

  // ===========================================================================
  // Sub-bank arbitration, capture first, stream last
  // ===========================================================================

  logic                                 side_any;
  logic                                 credit_ok;
  logic                                 wdata_ok;
  logic      [        1:0]              inflight;
  logic                                 emit_a;
  logic                                 emit_b;

  logic      [NUM_SUB-1:0]              s1_ce_r;
  logic      [NUM_SUB-1:0]              s1_we_r;
  logic      [NUM_SUB-1:0][ SUB_AW-1:0] s1_row_r;
  logic      [NUM_SUB-1:0][CWORD_W-1:0] s1_wd_r;
  sub_tag_t  [NUM_SUB-1:0]              s1_tag_r;
  acc_flag_t                            s1_flag_r;
  logic                                 s1_wfinal_r;
  logic      [NUM_SUB-1:0]              s1_stream_wr_r;
  sub_tag_t  [NUM_SUB-1:0]              s2_tag_r;
  acc_flag_t                            s2_flag_r;
  logic                                 pend_b_r;

  assign o_scl_grant = i_scl.valid && !i_cap[i_scl.sub].valid;

  // The stall takes the capture write as addressed, before its home check,
  // which refuses only a write that a_cap_home flags. The scalar request
  // counts whether or not it wins its sub-bank, because a capture write,
  // its only rival, stalls the stream anyway.
  assign side_any = i_scl.valid || i_cap_busy;

  // Read credit, two beats per access in flight at most
  assign inflight = 2'(s1_flag_r.valid) + 2'(s2_flag_r.valid) + 2'(pend_b_r);
  assign credit_ok = (count_r + FIFO_CW'(inflight)) <= FIFO_CW'(FIFO_DEPTH - 4);

  // Write data present in the FIFO
  assign wdata_ok = acc.need_b ? (count_r >= FIFO_CW'(2)) : (count_r >= FIFO_CW'(1));

  always_comb begin
    if (acc.table_rd) begin
      go_open = acc.valid && !side_any;
    end else if (acc.dir == DIR_WRITE) begin
      go_open = acc.valid && !side_any && wdata_ok;
    end else begin
      go_open = acc.valid && !side_any && credit_ok;
    end
  end

  assign go = go_open && !restart;

  // The FIFO pops take the grant before the restart term, because a restart
  // clears the pointers and the count anyway. This keeps the load and kill
  // decode off the count adder.
  assign emit_a = go_open && !acc.table_rd && (acc.adv || acc.final_acc);
  assign emit_b = go_open && !acc.table_rd && acc.final_acc && acc.flush_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_ce_r     <= '0;
      s1_we_r     <= '0;
      s1_tag_r    <= '0;
      s1_flag_r   <= '0;
      s1_wfinal_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SUB; s++) begin
        s1_ce_r[s]  <= 1'b0;
        s1_we_r[s]  <= 1'b0;
        s1_tag_r[s] <= '0;
        if (i_cap[s].valid) begin
          s1_ce_r[s] <= 1'b1;
          s1_we_r[s] <= 1'b1;
        end else if (o_scl_grant && (i_scl.sub == 2'(s))) begin
          s1_ce_r[s]      <= 1'b1;
          s1_we_r[s]      <= i_scl.write;
          s1_tag_r[s].src <= i_scl.write ? SRC_NONE : SRC_SCALAR;
        end else if (go) begin
          for (int j = 0; j < NUM_LANE; j++) begin
            if (acc.lanes[j] && (acc.sub[j] == 2'(s))) begin
              logic wr_lane;
              logic src_mask;
              src_mask = acc.off[j] ? head1.mask[acc.elane[j]] : head0.mask[acc.elane[j]];
              wr_lane  = (acc.dir == DIR_WRITE) && !acc.table_rd;
              s1_ce_r[s]        <= !wr_lane || src_mask;
              s1_we_r[s]        <= wr_lane;
              s1_tag_r[s].src   <= acc.table_rd ? SRC_TABLE : (wr_lane ? SRC_NONE : SRC_STREAM);
              s1_tag_r[s].elane <= acc.elane[j];
              s1_tag_r[s].off   <= acc.off[j];
            end
          end
        end
      end

      s1_flag_r.valid     <= go && !acc.table_rd && (acc.dir == DIR_READ);
      s1_flag_r.adv       <= acc.adv;
      s1_flag_r.final_acc <= acc.final_acc;
      s1_flag_r.flush_b   <= acc.flush_b;
      s1_wfinal_r         <= go && !acc.table_rd && (acc.dir == DIR_WRITE) && acc.final_acc;

      // A restart squashes the stream accesses not yet in the RAM
      if (restart) begin
        s1_flag_r   <= '0;
        s1_wfinal_r <= 1'b0;
        for (int s = 0; s < NUM_SUB; s++) begin
          if (!i_cap[s].valid && !(o_scl_grant && (i_scl.sub == 2'(s)))) begin
            s1_ce_r[s]  <= 1'b0;
            s1_tag_r[s] <= '0;
          end
        end
      end
    end
  end

  // Row and write data take the grant without the restart, which clears the
  // enable of a squashed stream access anyway
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      if (i_cap[s].valid) begin
        s1_row_r[s] <= i_cap[s].row;
        s1_wd_r[s]  <= i_cap[s].data;
      end else if (o_scl_grant && (i_scl.sub == 2'(s))) begin
        s1_row_r[s] <= i_scl.row;
        s1_wd_r[s]  <= i_scl.data;
      end else if (go_open) begin
        for (int j = 0; j < NUM_LANE; j++) begin
          if (acc.lanes[j] && (acc.sub[j] == 2'(s))) begin
            s1_row_r[s] <= acc.addr[j][WORD_AW-1:2];
            s1_wd_r[s]  <= acc.off[j] ? head1.data[acc.elane[j]] : head0.data[acc.elane[j]];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sub-bank RAMs
  // ===========================================================================

  logic [NUM_SUB-1:0]              ram_ce;
  logic [NUM_SUB-1:0][CWORD_W-1:0] ram_rd;

  for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
    // Stream writes still in S1 at a restart are squashed here
    assign ram_ce[s] = s1_ce_r[s] && !(restart && s1_stream_wr_r[s]);

    ak_ram_sp #(
        .DEPTH(SUB_ROWS),
        .WIDTH(CWORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce[s]),
        .i_we   (s1_we_r[s]),
        .i_addr (s1_row_r[s]),
        .i_wdata(s1_wd_r[s]),
        .o_rdata(ram_rd[s])
    );
  end

  // Marks S1 writes that belong to the stream, so a restart can squash them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_stream_wr_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SUB; s++) begin
        s1_stream_wr_r[s] <= 1'b0;
        if (!i_cap[s].valid && !(o_scl_grant && (i_scl.sub == 2'(s))) && go && !restart &&
            (acc.dir == DIR_WRITE) && !acc.table_rd) begin
          for (int j = 0; j < NUM_LANE; j++) begin
            if (acc.lanes[j] && (acc.sub[j] == 2'(s))) s1_stream_wr_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read return and beat assembly
  // ===========================================================================

  beat_t asm_a_r;
  beat_t asm_b_r;
  beat_t merged_a;
  beat_t merged_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_tag_r  <= '0;
      s2_flag_r <= '0;
    end else begin
      s2_tag_r  <= s1_tag_r;
      s2_flag_r <= s1_flag_r;
      if (restart) begin
        s2_flag_r <= '0;
        for (int s = 0; s < NUM_SUB; s++) begin
          if (s1_tag_r[s].src != SRC_SCALAR) s2_tag_r[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    tab_valid    = '0;
    tab_data     = '0;
    o_scl_rvalid = 1'b0;
    o_scl_rdata  = '0;
    merged_a     = asm_a_r;
    merged_b     = asm_b_r;
    for (int s = 0; s < NUM_SUB; s++) begin
      case (s2_tag_r[s].src)
        SRC_TABLE: begin
          tab_valid[s2_tag_r[s].elane] = 1'b1;
          tab_data[s2_tag_r[s].elane]  = ram_rd[s][IDX_W-1:0];
        end
        SRC_SCALAR: begin
          o_scl_rvalid = 1'b1;
          o_scl_rdata  = ram_rd[s];
        end
        SRC_STREAM: begin
          if (s2_tag_r[s].off) begin
            merged_b.data[s2_tag_r[s].elane] = ram_rd[s];
            merged_b.mask[s2_tag_r[s].elane] = 1'b1;
          end else begin
            merged_a.data[s2_tag_r[s].elane] = ram_rd[s];
            merged_a.mask[s2_tag_r[s].elane] = 1'b1;
          end
        end
        default: ;
      endcase
    end
    merged_a.last = s2_flag_r.final_acc && !s2_flag_r.flush_b;
    merged_b.last = 1'b1;
  end

  logic  asm_push;
  beat_t asm_beat;

  always_comb begin
    asm_push = 1'b0;
    asm_beat = merged_a;
    if (pend_b_r) begin
      asm_push = 1'b1;
      asm_beat = asm_b_r;
    end else if (s2_flag_r.valid && (s2_flag_r.adv || s2_flag_r.final_acc)) begin
      asm_push = 1'b1;
      asm_beat = merged_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_a_r.mask <= '0;
      asm_b_r.mask <= '0;
      pend_b_r     <= 1'b0;
    end else if (restart) begin
      asm_a_r.mask <= '0;
      asm_b_r.mask <= '0;
      pend_b_r     <= 1'b0;
    end else begin
      if (pend_b_r) begin
        pend_b_r     <= 1'b0;
        asm_b_r.mask <= '0;
      end
      if (s2_flag_r.valid) begin
        if (s2_flag_r.final_acc) begin
          asm_a_r.mask <= '0;
          asm_b_r.mask <= merged_b.mask;
          asm_b_r.last <= merged_b.last;
          pend_b_r     <= s2_flag_r.flush_b;
          if (!s2_flag_r.flush_b) asm_b_r.mask <= '0;
        end else if (s2_flag_r.adv) begin
          asm_a_r.mask <= merged_b.mask;
          asm_a_r.last <= 1'b0;
          asm_b_r.mask <= '0;
        end else begin
          asm_a_r.mask <= merged_a.mask;
          asm_a_r.last <= merged_a.last;
          asm_b_r.mask <= merged_b.mask;
          asm_b_r.last <= merged_b.last;
        end
      end
    end
  end

  // Lane data follows the masks without the restart, which clears every mask
  always_ff @(posedge i_clk) begin
    if (s2_flag_r.valid) begin
      if (s2_flag_r.final_acc) begin
        asm_b_r.data <= merged_b.data;
      end else if (s2_flag_r.adv) begin
        asm_a_r.data <= merged_b.data;
      end else begin
        asm_a_r.data <= merged_a.data;
        asm_b_r.data <= merged_b.data;
      end
    end
  end

  // ===========================================================================
  // FIFO pointers
  // ===========================================================================

  always_comb begin
    if (gen_dir == DIR_WRITE) begin
      push      = i_wbeat_valid;
      push_beat = i_wbeat;
      pop_n     = emit_b ? 2'd2 : (emit_a ? 2'd1 : 2'd0);
    end else begin
      push      = asm_push;
      push_beat = asm_beat;
      pop_n     = i_rd_pop ? 2'd1 : 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else if (restart) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + FIFO_AW'(pop_n);
      wr_ptr_r <= wr_ptr_r + FIFO_AW'(push);
      count_r  <= count_r + FIFO_CW'(push) - FIFO_CW'(pop_n);
    end
  end

  // A beat written in a restart cycle lies past the cleared count and is
  // never read, so the write takes no restart term
  always_ff @(posedge i_clk) begin
    if (push) fifo_r[wr_ptr_r] <= push_beat;
  end

  // ===========================================================================
  // Crossbar side and status
  // ===========================================================================

  logic               wr_ready_r;
  logic               wr_last_r;
  logic [FIFO_CW-1:0] count_nxt;

  assign count_nxt = count_r + FIFO_CW'(push) - FIFO_CW'(pop_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ready_r <= 1'b0;
      wr_last_r  <= 1'b0;
    end else begin
      wr_ready_r <= !restart && gen_busy && (gen_dir == DIR_WRITE) &&
                    (count_nxt <= FIFO_CW'(FIFO_DEPTH - 3));
      wr_last_r <= s1_wfinal_r && !restart;
    end
  end

  // Ready is a register alone, to keep the load and kill decode off the path
  // to the units. A beat taken in the cycle of a restart is dropped by the
  // crossbar, and it can only belong to a stream that is being squashed,
  // because a write stream is reloaded only after idle.
  assign o_wr_ready = wr_ready_r;
  assign o_wr_last = wr_last_r;
  assign o_rd_valid = (gen_dir == DIR_READ) && (count_r != '0);
  assign o_rd_beat = head0;
  assign o_fault = gen_fault;
  assign o_idle     = !gen_busy && !s1_flag_r.valid && !s2_flag_r.valid && !pend_b_r &&
                      !(|s1_stream_wr_r) && !s1_wfinal_r &&
                      ((gen_dir == DIR_WRITE) || (count_r == '0));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fifo_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !restart |-> (count_r + FIFO_CW'(push)) >= FIFO_CW'(pop_n) &&
                 (count_r + FIFO_CW'(push) - FIFO_CW'(pop_n)) <= FIFO_CW'(FIFO_DEPTH));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_pop |-> o_rd_valid);
  a_push_b_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_b_r |-> !s2_flag_r.valid);
  a_cap_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap[0].valid || i_cap[1].valid || i_cap[2].valid || i_cap[3].valid |-> i_cap_busy);
  a_scl_one_sub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scl_grant |-> !i_cap[i_scl.sub].valid);
`endif

endmodule
