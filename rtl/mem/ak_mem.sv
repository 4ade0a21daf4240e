// =============================================================================
// ak_mem.sv : data banks, crossbar and bank ownership
// =============================================================================

module ak_mem
  import ak_pkg::*;
  import ak_mem_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stream ports
    input  strm_req_t [NUM_PORT-1:0] i_strm_req,
    output strm_rsp_t [NUM_PORT-1:0] o_strm_rsp,
    input  strm_ctl_t [NUM_PORT-1:0] i_strm_ctl,
    input  logic      [  BANK_W-1:0] i_dma_wr_bank,

    // Job and ownership issue
    input  logic       [NUM_UNIT-1:0] i_job_valid,
    input  logic       [NUM_UNIT-1:0] i_job_ready,
    input  job_t                      i_job,
    input  own_op_t                   i_own_op,
    output bank_stat_t [   BANKS-1:0] o_bank_stat,
    output ev_post_t   [   BANKS-1:0] o_ev_post,

    // Abort
    input  kill_t i_kill,
    output logic  o_kill_ack,

    // Capture
    input  cap_wr_t  [NUM_SPORT-1:0]             i_cap_wr,
    input  logic     [NUM_SPORT-1:0][CHAN_W-1:0] i_cap_chan,
    input  cap_own_t [ NUM_CHAN-1:0]             i_cap_own,
    output logic     [ NUM_CHAN-1:0]             o_chan_home,

    // Scalar access
    input  scalar_req_t i_ctl_scalar_req,
    output scalar_rsp_t o_ctl_scalar_rsp,
    input  scalar_req_t i_dbg_scalar_req,
    output scalar_rsp_t o_dbg_scalar_rsp,

    // Registers
    input  bus_req_t i_reg_req,
    output bus_rsp_t o_reg_rsp
);

  // Bank numbers are decoded on the bits that BANKS needs
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // ===========================================================================
  // Connection control, registered at the unit boundary
  // ===========================================================================

  logic      [NUM_PORT-1:0] ctl_load_r;
  logic      [NUM_PORT-1:0] ctl_drop_r;
  sdesc_t    [NUM_PORT-1:0] ctl_desc_r;
  strm_ctl_t [NUM_PORT-1:0] ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_load_r <= '0;
      ctl_drop_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORT; p++) begin
        ctl_load_r[p] <= i_strm_ctl[p].load;
        ctl_drop_r[p] <= i_strm_ctl[p].drop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORT; p++) ctl_desc_r[p] <= i_strm_ctl[p].desc;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) begin
      ctl_r[p].load = ctl_load_r[p];
      ctl_r[p].drop = ctl_drop_r[p];
      ctl_r[p].desc = ctl_desc_r[p];
    end
  end

  // ===========================================================================
  // Ownership, tickets and connections
  // ===========================================================================

  bank_cmd_t [   BANKS-1:0]             cmd;
  logic      [   BANKS-1:0]             bank_conn;
  logic      [   BANKS-1:0][PORT_W-1:0] bank_port;
  logic      [NUM_PORT-1:0]             port_conn;
  logic      [NUM_PORT-1:0][BANK_W-1:0] port_bank;
  logic                                 reg_wr;
  logic      [  BANK_W-1:0]             reg_bank;
  logic                                 reg_bind;
  logic      [  CHAN_W-1:0]             reg_chan;
  logic                                 reg_ok;

  // The kill is taken one cycle late so that its decode starts from a
  // register. The controller issues nothing of the group once the kill is up,
  // and a ticket taken in that cycle is still made void. The group set is
  // registered already cleared while the kill is down, so the ownership block
  // can use it without the valid term in front of its wide fan-out.
  kill_t                                kill_q;
  logic                                 own_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_q <= '0;
    end else begin
      kill_q.valid  <= i_kill.valid;
      kill_q.groups <= i_kill.valid ? i_kill.groups : '0;
    end
  end

  assign o_kill_ack = own_ack && i_kill.valid;

  ak_mem_own #(
      .BANKS(BANKS)
  ) u_own (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(i_job_valid),
      .i_job_ready(i_job_ready),
      .i_job      (i_job),
      .i_own_op   (i_own_op),
      .i_ctl      (ctl_r),
      .i_kill     (kill_q),
      .o_kill_ack (own_ack),
      .i_cap_own  (i_cap_own),
      .i_reg_wr   (reg_wr),
      .i_reg_bank (reg_bank),
      .i_reg_bind (reg_bind),
      .i_reg_chan (reg_chan),
      .o_reg_ok   (reg_ok),
      .o_bank_stat(o_bank_stat),
      .o_ev_post  (o_ev_post),
      .o_chan_home(o_chan_home),
      .o_cmd      (cmd),
      .o_bank_conn(bank_conn),
      .o_bank_port(bank_port),
      .o_port_conn(port_conn),
      .o_port_bank(port_bank)
  );

  // ===========================================================================
  // Capture writes, lower sample port first per sub-bank
  // ===========================================================================

  logic    [NUM_SPORT-1:0][  BANKS-1:0] cap_hit_r;
  cap_wr_t [NUM_SPORT-1:0]              cap_r;
  logic    [NUM_SPORT-1:0][ CHAN_W-1:0] cap_chan_r;
  side_t   [    BANKS-1:0][NUM_SUB-1:0] cap_side;
  logic    [NUM_SPORT-1:0]              cap_drop;
  logic    [NUM_SPORT-1:0]              cap_lost;

  // The bank of each write is decoded before its register, so the home
  // check below reads each bank's home without a select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_hit_r <= '0;
    end else begin
      for (int p = 0; p < NUM_SPORT; p++) begin
        for (int b = 0; b < BANKS; b++) begin
          cap_hit_r[p][b] <= i_cap_wr[p].valid && (i_cap_wr[p].bank == BANK_W'(b));
        end
      end
    end
  end

  // The sub-bank of each write is also worked out before its register, so
  // the scalar grant does not wait for the digit sum
  logic [NUM_SPORT-1:0][1:0] cap_sub_r;

  always_ff @(posedge i_clk) begin
    cap_r      <= i_cap_wr;
    cap_chan_r <= i_cap_chan;
    for (int p = 0; p < NUM_SPORT; p++) cap_sub_r[p] <= sub_of(i_cap_wr[p].word);
  end

  logic [BANKS-1:0] cap_busy;

  always_comb begin
    cap_busy = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < NUM_SPORT; p++) cap_busy[b] |= cap_hit_r[p][b];
    end
  end

  // Each sub-bank goes to the lowest sample port that asks for it, decided
  // for all ports at once. A loop that marks the sub-bank taken port by port
  // builds a chain through every port's data select.
  logic [BANKS-1:0][NUM_SUB-1:0][NUM_SPORT-1:0] cap_req;
  logic [BANKS-1:0][NUM_SUB-1:0][NUM_SPORT-1:0] cap_win;

  always_comb begin
    cap_drop = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < NUM_SPORT; p++) begin
        owner_t chan;
        logic   home_ok;
        chan.kind = OWN_CHAN;
        chan.id   = GROUP_W'(cap_chan_r[p]);
        home_ok   = owner_eq(o_bank_stat[b].home, chan);
        if (cap_hit_r[p][b] && !home_ok) cap_drop[p] = 1'b1;
        for (int s = 0; s < NUM_SUB; s++) begin
          cap_req[b][s][p] = cap_hit_r[p][b] && home_ok && (cap_sub_r[p] == 2'(s));
        end
      end
    end
  end

  always_comb begin
    cap_lost = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        logic taken;
        taken = 1'b0;
        for (int p = 0; p < NUM_SPORT; p++) begin
          cap_win[b][s][p] = cap_req[b][s][p] && !taken;
          if (cap_req[b][s][p] && taken) cap_lost[p] = 1'b1;
          taken = taken || cap_req[b][s][p];
        end
      end
    end
  end

  always_comb begin
    cap_side = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        cap_side[b][s].valid = |cap_req[b][s];
        cap_side[b][s].write = |cap_req[b][s];
        cap_side[b][s].sub   = (|cap_req[b][s]) ? 2'(s) : 2'd0;
        for (int p = 0; p < NUM_SPORT; p++) begin
          if (cap_win[b][s][p]) begin
            cap_side[b][s].row |= cap_r[p].word[WORD_AW-1:2];
            cap_side[b][s].data |= cap_r[p].data;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scalar path
  // ===========================================================================

  side_t                            scl;
  logic  [ BANK_W-1:0]              scl_bank;
  logic  [  BANKS-1:0]              scl_grant;
  logic  [  BANKS-1:0]              scl_rvalid;
  logic  [  BANKS-1:0][CWORD_W-1:0] scl_rdata;
  logic  [CWORD_W-1:0]              scl_rdata_any;

  always_comb begin
    scl_rdata_any = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (scl_rvalid[b]) scl_rdata_any = scl_rdata[b];
    end
  end

  ak_mem_scalar #(
      .BANKS(BANKS)
  ) u_scalar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctl_req  (i_ctl_scalar_req),
      .o_ctl_rsp  (o_ctl_scalar_rsp),
      .i_dbg_req  (i_dbg_scalar_req),
      .o_dbg_rsp  (o_dbg_scalar_rsp),
      .i_bank_stat(o_bank_stat),
      .o_scl      (scl),
      .o_scl_bank (scl_bank),
      .i_grant    (scl_grant[scl_bank[BANK_SEL_W-1:0]]),
      .i_rvalid   (|scl_rvalid),
      .i_rdata    (scl_rdata_any)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic  [BANKS-1:0] wbeat_valid;
  beat_t [BANKS-1:0] wbeat;
  logic  [BANKS-1:0] wr_ready;
  logic  [BANKS-1:0] rd_valid;
  beat_t [BANKS-1:0] rd_beat;
  logic  [BANKS-1:0] rd_pop;
  logic  [BANKS-1:0] idle;
  logic  [BANKS-1:0] fault;
  logic  [BANKS-1:0] wr_last;
  logic  [BANKS-1:0] restart;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    side_t bank_scl;

    always_comb begin
      bank_scl       = scl;
      bank_scl.valid = scl.valid && (scl_bank == BANK_W'(b));
    end

    assign restart[b] = cmd[b].queued || cmd[b].flush;

    ak_mem_bank u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cmd        (cmd[b]),
        .i_cap        (cap_side[b]),
        .i_cap_busy   (cap_busy[b]),
        .i_scl        (bank_scl),
        .o_scl_grant  (scl_grant[b]),
        .o_scl_rvalid (scl_rvalid[b]),
        .o_scl_rdata  (scl_rdata[b]),
        .i_wbeat_valid(wbeat_valid[b]),
        .i_wbeat      (wbeat[b]),
        .o_wr_ready   (wr_ready[b]),
        .o_rd_valid   (rd_valid[b]),
        .o_rd_beat    (rd_beat[b]),
        .i_rd_pop     (rd_pop[b]),
        .o_idle       (idle[b]),
        .o_fault      (fault[b]),
        .o_wr_last    (wr_last[b])
    );
  end

  // ===========================================================================
  // Crossbar
  // ===========================================================================

  ak_mem_xbar #(
      .BANKS(BANKS)
  ) u_xbar (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_strm_req   (i_strm_req),
      .o_strm_rsp   (o_strm_rsp),
      .i_dma_wr_bank(i_dma_wr_bank),
      .i_bank_conn  (bank_conn),
      .i_bank_port  (bank_port),
      .i_port_conn  (port_conn),
      .i_port_bank  (port_bank),
      .i_restart    (restart),
      .o_wbeat_valid(wbeat_valid),
      .o_wbeat      (wbeat),
      .i_wr_ready   (wr_ready),
      .i_rd_valid   (rd_valid),
      .i_rd_beat    (rd_beat),
      .o_rd_pop     (rd_pop),
      .i_idle       (idle),
      .i_fault      (fault),
      .i_wr_last    (wr_last)
  );

  // ===========================================================================
  // Bank registers
  // ===========================================================================

  localparam logic [11:0] REG_PAGE = 12'(({8'h0, REG_BASE} + {8'h0, 8'h0, REG_BANK_OFF}) >> 8);
  localparam logic [7:0] OFF_CHAN_HOME = 8'h80;

  logic              reg_take;
  logic              reg_hit;
  logic [       7:0] reg_off;
  logic [BANK_W-1:0] reg_sel;
  logic              reg_rvalid_r;
  logic              reg_err_r;
  logic [  XLEN-1:0] reg_rdata_r;
  logic              reg_err;
  logic              reg_read_ok;
  logic [  XLEN-1:0] reg_rdata;

  assign reg_take = i_rst_n && i_reg_req.valid;
  assign reg_hit = (i_reg_req.addr[ADDR_W-1:8] == REG_PAGE);
  assign reg_off = i_reg_req.addr[7:0];
  assign reg_sel = reg_off[6:3];

  assign reg_wr   = reg_take && reg_hit && i_reg_req.write && !reg_off[7] && reg_off[2] && (reg_off[1:0] == 2'd0);
  assign reg_bank = reg_sel;
  assign reg_bind = i_reg_req.wdata[8];
  assign reg_chan = i_reg_req.wdata[CHAN_W-1:0];

  bank_stat_t st;

  assign st = o_bank_stat[reg_sel[BANK_SEL_W-1:0]];

  always_comb begin
    reg_err   = 1'b0;
    reg_rdata = '0;
    if (!reg_hit || (reg_off[1:0] != 2'd0)) begin
      reg_err = 1'b1;
    end else if (!reg_off[7]) begin
      if (!reg_off[2]) begin
        reg_err = i_reg_req.write;
        reg_rdata = {
          1'b0,
          st.ticket_serve,
          1'b0,
          st.ticket_next,
          1'b0,
          st.home.kind,
          st.home.id,
          1'b0,
          st.owner_final.kind,
          st.owner_final.id,
          1'b0,
          st.owner.kind,
          st.owner.id
        };
      end else if (i_reg_req.write) begin
        reg_err = !reg_ok;
      end else begin
        reg_rdata = {23'd0, st.home.kind == OWN_CHAN, 7'd0, st.home.id[0]};
      end
    end else if (reg_off == OFF_CHAN_HOME) begin
      reg_err   = i_reg_req.write;
      reg_rdata = XLEN'(o_chan_home);
    end else begin
      reg_err = 1'b1;
    end
  end

  // Read data takes its own decode, so the bind check of a write stays off it
  assign reg_read_ok = reg_hit && !i_reg_req.write && (reg_off[1:0] == 2'd0) &&
                       (!reg_off[7] || (reg_off == OFF_CHAN_HOME));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_rvalid_r <= 1'b0;
      reg_err_r    <= 1'b0;
      reg_rdata_r  <= '0;
    end else begin
      reg_rvalid_r <= reg_take;
      reg_err_r    <= reg_take && reg_err;
      reg_rdata_r  <= (reg_take && reg_read_ok) ? reg_rdata : '0;
    end
  end

  always_comb begin
    o_reg_rsp        = '0;
    o_reg_rsp.ready  = i_rst_n;
    o_reg_rsp.rvalid = reg_rvalid_r;
    o_reg_rsp.rdata  = reg_rdata_r;
    o_reg_rsp.err    = reg_err_r;
  end

  // Strobes are checked by the register decoder upstream
  logic unused_reg;
  assign unused_reg = ^{i_reg_req.strobe, st.ticket_full, st.quiet};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Capture writes go only to banks bound to the writing channel
  a_cap_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_drop == '0);
  a_cap_sub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_lost == '0);

  for (genvar b = 0; b < BANKS; b++) begin : g_assert
    // Only the owner's agents reach a bank through a stream
    a_stream_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !idle[b] && bank_conn[b] && !kill_q.valid |-> o_bank_stat[b].owner.kind == OWN_GROUP);
    // A controller access is served only for the current owner
    a_scalar_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scl_grant[b] && !u_scalar.req_r.debug |->
        owner_eq(
        o_bank_stat[b].owner, group_owner(u_scalar.req_r.group)
    ));
    // One owner kind and id per bank, never a group tag with a channel home
    a_home_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_stat[b].home.kind != OWN_GROUP);
  end

  // Acknowledge bound, with every unit dropping its killed job within
  // KILL_UNIT_MAX cycles
  logic [7:0] kill_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_kill.valid) kill_len_r <= '0;
    else if (kill_len_r != '1) kill_len_r <= kill_len_r + 8'd1;
  end

  a_kill_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid && kill_len_r >= 8'(MEM_ACK_MAX) |-> o_kill_ack);

  // The controller withdraws a waiting request only when its group is killed.
  // The start edge is sampled out of reset, because disable iff reads the
  // current i_rst_n, which a driver at the clock edge has already raised at the
  // edge of a one-cycle reset.
  a_ctl_scalar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_ctl_scalar_req.valid && !o_ctl_scalar_rsp.ready |=> i_ctl_scalar_req.valid ||
      (i_kill.valid && i_kill.groups[$past(
      i_ctl_scalar_req.group
  )]));
`endif

endmodule
