// =============================================================================
// ak_fv_mem.sv : ak_mem ownership harness, four banks
// =============================================================================

module ak_fv_mem
  import ak_pkg::*;
  import ak_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job issue
    input logic                     i_job_valid,
    input logic                     i_job_ready,
    input logic                     i_job_dma,
    input logic                     i_job_fast,
    input logic                     i_job_dir,
    input logic [         1:0]      i_job_group,
    input logic [NUM_DESC-1:0]      i_job_desc_valid,
    input logic [NUM_DESC-1:0][1:0] i_job_bank,

    // Ownership operation
    input logic       i_op_valid,
    input logic [1:0] i_op_kind,
    input logic [1:0] i_op_bank,
    input logic [1:0] i_op_group,
    input logic [1:0] i_op_target,

    // Load and drop on the five ports in use
    input logic [4:0]      i_load,
    input logic [4:0]      i_drop,
    input logic [4:0][1:0] i_ctl_bank,

    // Kill
    input logic       i_kill_valid,
    input logic [3:0] i_kill_groups,

    // Capture rings and capture writes
    input logic [ NUM_CHAN-1:0]              i_cap_own_valid,
    input logic [ NUM_CHAN-1:0][        1:0] i_cap_own_op,
    input logic [ NUM_CHAN-1:0][        3:0] i_cap_own_banks,
    input logic [ NUM_CHAN-1:0][        1:0] i_cap_own_group,
    input logic [NUM_SPORT-1:0]              i_cap_valid,
    input logic [NUM_SPORT-1:0][        1:0] i_cap_bank,
    input logic [NUM_SPORT-1:0][WORD_AW-1:0] i_cap_word,
    input logic [NUM_SPORT-1:0]              i_cap_chan,

    // Scalar requests
    input logic               i_scl_valid,
    input logic               i_scl_write,
    input logic [        3:0] i_scl_strobe,
    input logic [        1:0] i_scl_bank,
    input logic [        1:0] i_scl_group,
    input logic [WORD_AW-1:0] i_scl_word,
    input logic               i_dbg_valid,
    input logic [        1:0] i_dbg_bank,

    // Bank control register
    input logic       i_reg_valid,
    input logic       i_reg_write,
    input logic [1:0] i_reg_bank,
    input logic       i_reg_bind,
    input logic       i_reg_chan
);

  localparam int unsigned NB = 4;
  localparam int unsigned NP = 5;
  localparam port_e PORT_OF[NP] = '{
      PORT_CMAC0_A,
      PORT_CMAC0_B,
      PORT_CMAC0_D,
      PORT_DMA_TO,
      PORT_DMA_FROM
  };
  localparam logic [NUM_PORT-1:0] PORTS_IN_USE = NUM_PORT'(1) << PORT_CMAC0_A | NUM_PORT'(1) << PORT_CMAC0_B |
      NUM_PORT'(1) << PORT_CMAC0_D | NUM_PORT'(1) << PORT_DMA_TO | NUM_PORT'(1) << PORT_DMA_FROM;
  localparam logic [2:0] PORT_INDEX[NUM_PORT] = '{
      PORT_CMAC0_A:  3'd0,
      PORT_CMAC0_B:  3'd1,
      PORT_CMAC0_D:  3'd2,
      PORT_DMA_TO:   3'd3,
      PORT_DMA_FROM: 3'd4,
      default:       3'd7
  };
  localparam logic [ADDR_W-1:0] BANK_REG_ADDR = REG_BASE + ADDR_W'(REG_BANK_OFF);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic        [ NUM_UNIT-1:0]             job_valid;
  logic        [ NUM_UNIT-1:0]             job_ready;
  job_t                                    job;
  own_op_t                                 own_op;
  strm_ctl_t   [ NUM_PORT-1:0]             strm_ctl;
  kill_t                                   kill;
  cap_own_t    [ NUM_CHAN-1:0]             cap_own;
  cap_wr_t     [NUM_SPORT-1:0]             cap_wr;
  logic        [NUM_SPORT-1:0][CHAN_W-1:0] cap_chan;
  scalar_req_t                             ctl_req;
  scalar_req_t                             dbg_req;
  scalar_rsp_t                             ctl_rsp;
  scalar_rsp_t                             dbg_rsp;
  bus_req_t                                reg_req;
  bus_rsp_t                                reg_rsp;
  bank_stat_t  [ NUM_BANK-1:0]             stat;
  ev_post_t    [ NUM_BANK-1:0]             ev_post;
  logic                                    kill_ack;
  logic        [ NUM_CHAN-1:0]             chan_home;
  strm_rsp_t   [ NUM_PORT-1:0]             strm_rsp;

  always_comb begin
    job_valid                                  = '0;
    job_valid[i_job_dma?UNIT_DMA : UNIT_CMAC0] = i_job_valid;
    job_ready                                  = {NUM_UNIT{i_job_ready}};

    job                                        = '0;
    job.unit                                   = i_job_dma ? UNIT_DMA : UNIT_CMAC0;
    job.group                                  = GROUP_W'(i_job_group);
    job.fast                                   = i_job_fast;
    job.desc_valid                             = i_job_desc_valid;
    for (int i = 0; i < NUM_DESC; i++) begin
      job.desc[i].bank = BANK_W'(i_job_bank[i]);
      job.desc[i].dir  = i_job_dir;
      job.ticket[i]    = stat[i_job_bank[i]].ticket_next;
    end

    own_op        = '0;
    own_op.valid  = i_op_valid;
    own_op.op     = bank_op_e'(i_op_kind);
    own_op.bank   = BANK_W'(i_op_bank);
    own_op.group  = GROUP_W'(i_op_group);
    own_op.target = GROUP_W'(i_op_target);

    strm_ctl      = '0;
    for (int k = 0; k < NP; k++) begin
      strm_ctl[PORT_OF[k]].load      = i_load[k];
      strm_ctl[PORT_OF[k]].drop      = i_drop[k];
      strm_ctl[PORT_OF[k]].desc.bank = BANK_W'(i_ctl_bank[k]);
    end

    kill.valid = i_kill_valid;
    kill.groups = NUM_GROUP'(i_kill_groups);

    for (int c = 0; c < NUM_CHAN; c++) begin
      cap_own[c].valid = i_cap_own_valid[c];
      cap_own[c].op    = cap_op_e'(i_cap_own_op[c]);
      cap_own[c].banks = NUM_BANK'(i_cap_own_banks[c]);
      cap_own[c].group = GROUP_W'(i_cap_own_group[c]);
    end

    cap_wr = '0;
    for (int p = 0; p < NUM_SPORT; p++) begin
      cap_wr[p].valid = i_cap_valid[p];
      cap_wr[p].bank  = BANK_W'(i_cap_bank[p]);
      cap_wr[p].word  = i_cap_word[p];
      cap_chan[p]     = i_cap_chan[p];
    end

    ctl_req        = '0;
    ctl_req.valid  = i_scl_valid;
    ctl_req.write  = i_scl_write;
    ctl_req.strobe = i_scl_strobe;
    ctl_req.bank   = BANK_W'(i_scl_bank);
    ctl_req.word   = i_scl_word;
    ctl_req.group  = GROUP_W'(i_scl_group);
    dbg_req        = '0;
    dbg_req.valid  = i_dbg_valid;
    dbg_req.debug  = 1'b1;
    dbg_req.bank   = BANK_W'(i_dbg_bank);

    reg_req        = '0;
    reg_req.valid  = i_reg_valid;
    reg_req.write  = i_reg_write;
    reg_req.addr   = BANK_REG_ADDR + ADDR_W'({i_reg_bank, 3'b100});
    reg_req.strobe = 4'hF;
    reg_req.wdata  = XLEN'({i_reg_bind, 7'd0, i_reg_chan});
  end

  ak_mem u_mem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_strm_req      ('0),
      .o_strm_rsp      (strm_rsp),
      .i_strm_ctl      (strm_ctl),
      .i_dma_wr_bank   ('0),
      .i_job_valid     (job_valid),
      .i_job_ready     (job_ready),
      .i_job           (job),
      .i_own_op        (own_op),
      .o_bank_stat     (stat),
      .o_ev_post       (ev_post),
      .i_kill          (kill),
      .o_kill_ack      (kill_ack),
      .i_cap_wr        (cap_wr),
      .i_cap_chan      (cap_chan),
      .i_cap_own       (cap_own),
      .o_chan_home     (chan_home),
      .i_ctl_scalar_req(ctl_req),
      .o_ctl_scalar_rsp(ctl_rsp),
      .i_dbg_scalar_req(dbg_req),
      .o_dbg_scalar_rsp(dbg_rsp),
      .i_reg_req       (reg_req),
      .o_reg_rsp       (reg_rsp)
  );

  // ===========================================================================
  // Shadow of the issued tickets
  // ===========================================================================

  typedef enum logic [1:0] {
    SK_JOB     = 2'd0,
    SK_CLAIM   = 2'd1,
    SK_GIVE    = 2'd2,
    SK_RELEASE = 2'd3
  } shadow_kind_e;

  typedef struct packed {
    shadow_kind_e kind;
    logic [1:0]   group;
    logic [1:0]   target;
    logic         has_port;
    logic [2:0]   port;
    logic         started;
    logic         void_tk;
    logic         to_home;
  } shadow_t;

  logic                              init_done_r = 1'b0;
  shadow_t [NB-1:0][MAX_TICKETS-1:0] slot_r;
  logic    [NB-1:0][   TICKET_W-1:0] next_r;
  logic    [NP-1:0]                  load_r;
  logic    [NP-1:0]                  drop_r;
  logic    [NP-1:0][            1:0] ctl_bank_r;
  logic                              kill_r;
  logic                              kill_2r;
  logic    [   3:0]                  kill_set_r;
  logic                              ack_seen_r;
  logic    [NB-1:0][            3:0] handed_r;
  logic                              after_kill_r;
  logic    [NB-1:0]                  kill_owned_r;

  logic                              job_take;
  logic                              op_take;
  logic                              kill_first;
  logic    [   3:0]                  kill_view;
  logic    [NB-1:0][   TICKET_W-1:0] serve;
  logic    [NB-1:0][   TICKET_W-1:0] used;
  shadow_t [NB-1:0]                  current;
  logic    [NB-1:0]                  load_hit;
  logic    [NB-1:0]                  drop_hit;

  // ak_mem acts on the kill from the cycle after it rises until the cycle
  // after it falls
  assign job_take   = i_job_valid && i_job_ready && !(kill_r && kill_set_r[i_job_group]);
  assign op_take    = i_op_valid && !(kill_r && kill_set_r[i_op_group]);
  assign kill_first = kill_r && !kill_2r;
  assign kill_view  = kill_r ? kill_set_r : 4'd0;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      serve[b]    = stat[b].ticket_serve;
      used[b]     = stat[b].ticket_next - stat[b].ticket_serve;
      current[b]  = slot_r[b][serve[b][1:0]];
      load_hit[b] = 1'b0;
      drop_hit[b] = 1'b0;
      for (int k = 0; k < NP; k++) begin
        if (load_r[k] && ctl_bank_r[k] == 2'(b) && current[b].has_port && current[b].port == 3'(k))
          load_hit[b] = 1'b1;
        if (drop_r[k] && ctl_bank_r[k] == 2'(b) && current[b].port == 3'(k)) drop_hit[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    ctl_bank_r  <= i_ctl_bank;
    if (!i_rst_n) begin
      slot_r       <= '0;
      next_r       <= '0;
      load_r       <= '0;
      drop_r       <= '0;
      kill_r       <= 1'b0;
      kill_2r      <= 1'b0;
      kill_owned_r <= '0;
      kill_set_r   <= '0;
      ack_seen_r   <= 1'b0;
      handed_r     <= '0;
      after_kill_r <= 1'b0;
    end else begin
      // connection control reaches the tickets one cycle late
      load_r     <= i_load;
      drop_r     <= i_drop;

      kill_r     <= i_kill_valid;
      kill_2r    <= kill_r;
      if (i_kill_valid) kill_set_r <= i_kill_groups;
      if (i_kill_valid && !kill_r) ack_seen_r <= 1'b0;
      else if (kill_ack) ack_seen_r <= 1'b1;

      // banks handed to each group since the last kill began
      for (int b = 0; b < NB; b++) begin
        for (int g = 0; g < 4; g++) begin
          logic post;
          post = ev_post[b].valid && ev_post[b].group == GROUP_W'(g);
          if (kill_first) handed_r[b][g] <= post;
          else if (post) handed_r[b][g] <= 1'b1;
        end
      end
      for (int b = 0; b < NB; b++) begin
        kill_owned_r[b] <= i_kill_valid && owned_by(i_kill_groups, stat[b].owner);
      end
      if (i_kill_valid && !kill_r) after_kill_r <= 1'b0;
      else if (kill_r && !i_kill_valid) after_kill_r <= 1'b1;

      for (int b = 0; b < NB; b++) begin
        // first load of the serving job
        if (used[b] != '0 && current[b].kind == SK_JOB && current[b].has_port && !current[b].started &&
            load_hit[b]) begin
          slot_r[b][serve[b][1:0]].started <= 1'b1;
        end

        // kill marks, as of the first cycle
        if (kill_first) begin
          for (int t = 0; t < MAX_TICKETS; t++) begin
            logic [1:0] s;
            s = 2'(serve[b] + TICKET_W'(t));
            if (TICKET_W'(t) < used[b]) begin
              if (slot_r[b][s].kind == SK_JOB && kill_set_r[slot_r[b][s].group])
                slot_r[b][s].void_tk <= 1'b1;
              if ((slot_r[b][s].kind == SK_CLAIM && kill_set_r[slot_r[b][s].group]) ||
                  (slot_r[b][s].kind == SK_GIVE && kill_set_r[slot_r[b][s].target]))
                slot_r[b][s].to_home <= 1'b1;
            end
          end
        end

        // new tickets
        if (job_take) begin
          for (int i = 0; i < NUM_DESC; i++) begin
            if (i_job_desc_valid[i] && i_job_bank[i] == 2'(b)) begin
              shadow_t entry;
              entry          = '0;
              entry.kind     = SK_JOB;
              entry.group    = i_job_group;
              entry.has_port = i_job_dma ? (i == 0) : (i < 3);
              entry.port     = i_job_dma ? (i_job_dir ? 3'd3 : 3'd4) : 3'(i);
              entry.started  = i_job_fast && entry.has_port;
              slot_r[b][next_r[b][1:0]] <= entry;
              next_r[b] <= next_r[b] + 1'b1;
            end
          end
        end
        if (op_take && i_op_bank == 2'(b)) begin
          shadow_t entry;
          entry        = '0;
          entry.kind   = shadow_kind_e'(2'(i_op_kind) + 2'd1);
          entry.group  = i_op_group;
          entry.target = i_op_target;
          // a give toward a group under kill is served as a release
          entry.to_home = (i_op_kind == 2'(BOP_GIVE)) && kill_r && kill_set_r[i_op_target];
          slot_r[b][next_r[b][1:0]] <= entry;
          next_r[b] <= next_r[b] + 1'b1;
        end
      end
    end
  end

  // Membership in a kill set of groups 0 to 3
  function automatic logic in_kill(input logic [3:0] set, input logic [GROUP_W-1:0] g);
    return (32'(g) < 4) && set[g[1:0]];
  endfunction

  function automatic logic owned_by(input logic [3:0] set, input owner_t o);
    return (o.kind == OWN_GROUP) && in_kill(set, o.id);
  endfunction

  // Port of the unit's ticket for a port of the harness
  function automatic logic [PORT_W-1:0] port_number(input logic [2:0] k);
    case (k)
      3'd0:    return PORT_W'(PORT_CMAC0_A);
      3'd1:    return PORT_W'(PORT_CMAC0_B);
      3'd2:    return PORT_W'(PORT_CMAC0_D);
      3'd3:    return PORT_W'(PORT_DMA_TO);
      default: return PORT_W'(PORT_DMA_FROM);
    endcase
  endfunction

  // Owner that a serving operation must leave behind. A claim or give toward
  // a group of the kill goes home also in the first cycle that ak_mem acts on
  // the kill, before the ticket carries its mark.
  function automatic owner_t op_result(input shadow_t s, input owner_t home, input logic [3:0] kill);
    owner_t o;
    if (s.to_home || s.kind == SK_RELEASE || (s.kind == SK_CLAIM && kill[s.group]) ||
        (s.kind == SK_GIVE && kill[s.target]))
      o = home;
    else if (s.kind == SK_CLAIM) o = group_owner(GROUP_W'(s.group));
    else o = group_owner(GROUP_W'(s.target));
    return o;
  endfunction

  // Step of each bank, judged one cycle later
  logic   [NB-1:0][TICKET_W-1:0] serve_r;
  logic   [NB-1:0]               skip_ok_r;
  logic   [NB-1:0]               op_served_r;
  logic   [NB-1:0]               owed_r;
  logic   [NB-1:0]               take_r;
  owner_t [NB-1:0]               op_owner_r;
  owner_t [NB-1:0]               op_home_r;
  logic                          rst_r;

  always_ff @(posedge i_clk) begin
    rst_r <= i_rst_n;
    for (int b = 0; b < NB; b++) begin
      serve_r[b] <= serve[b];
      skip_ok_r[b]   <= used[b] != '0 &&
                        (current[b].kind != SK_JOB ||
                         (current[b].started && drop_hit[b]) ||
                         (!current[b].started && !load_hit[b] && (current[b].void_tk || !current[b].has_port)));
      op_served_r[b] <= used[b] != '0 && current[b].kind != SK_JOB;
      // a head ticket that no unit held in the cycle before and is still
      // outstanding, and a unit taking the head job
      owed_r[b]      <= i_rst_n && rst_r && skip_ok_r[b] && serve[b] == serve_r[b];
      take_r[b]      <= used[b] != '0 && current[b].kind == SK_JOB && current[b].has_port && !current[b].started &&
                        load_hit[b];
      op_owner_r[b] <= op_result(current[b], stat[b].home, kill_view);
      op_home_r[b]  <= stat[b].home;
    end
  end

  // Controller request being served by the scalar path
  logic       scl_debug_r;
  logic [1:0] scl_group_r;

  always_ff @(posedge i_clk) begin
    if (ctl_rsp.ready && i_scl_valid) begin
      scl_debug_r <= 1'b0;
      scl_group_r <= i_scl_group;
    end else if (dbg_rsp.ready && i_dbg_valid) begin
      scl_debug_r <= 1'b1;
    end
  end

  // Capture writes as presented, one cycle earlier
  logic [NUM_SPORT-1:0]              cap_valid_r;
  logic [NUM_SPORT-1:0][        1:0] cap_bank_r;
  logic [NUM_SPORT-1:0][WORD_AW-1:0] cap_word_r;
  logic [NUM_SPORT-1:0]              cap_chan_r;

  always_ff @(posedge i_clk) begin
    cap_valid_r <= i_rst_n ? i_cap_valid : '0;
    cap_bank_r  <= i_cap_bank;
    cap_word_r  <= i_cap_word;
    cap_chan_r  <= i_cap_chan;
  end

  // ===========================================================================
  // Replay of the outstanding tickets
  // ===========================================================================

  for (genvar b = 0; b < NB; b++) begin : g_replay
    // Replaying the outstanding tickets from the current owner, with the
    // owed return at its ticket, must meet every job that is not void with
    // its own group and end at the final owner
    owner_t                replay;
    logic                  replay_moved;
    logic                  replay_jobs;
    logic   [TICKET_W-1:0] ret_ahead;
    logic                  slots_ok;

    always_comb begin
      replay       = stat[b].owner;
      replay_moved = u_mem.u_own.ret_moved_r[b];
      replay_jobs  = 1'b1;
      slots_ok     = 1'b1;
      ret_ahead    = u_mem.u_own.ret_tk_r[b] - serve[b];
      for (int t = 0; t < MAX_TICKETS; t++) begin
        logic    [TICKET_W-1:0] index;
        ticket_t                entry;
        shadow_t                mine;
        owner_t                 result;
        index = serve[b] + TICKET_W'(t);
        entry = u_mem.u_own.tk_r[b][index[1:0]];
        mine  = slot_r[b][index[1:0]];
        if (TICKET_W'(t) < used[b]) begin
          if (u_mem.u_own.ret_r[b] && u_mem.u_own.ret_tk_r[b] == index && !replay_moved) replay = stat[b].home;
          if (entry.kind == TK_JOB) begin
            if (!entry.void_tk && !owner_eq(replay, group_owner(entry.group))) replay_jobs = 1'b0;
            if (entry.to_home || (entry.started && (!entry.has_port || t != 0))) slots_ok = 1'b0;
            if (u_mem.u_own.ret_r[b] && !u_mem.u_own.ret_moved_r[b] && TICKET_W'(t) < ret_ahead &&
                !entry.void_tk && owner_eq(stat[b].owner, group_owner(entry.group)))
              slots_ok = 1'b0;
            if (mine.port > 3'd4 || (mine.has_port && mine.port != 3'(PORT_INDEX[entry.port]))) slots_ok = 1'b0;
            if (kill_r && kill_2r && in_kill(kill_set_r, entry.group) && !entry.void_tk) slots_ok = 1'b0;
          end else begin
            if (entry.void_tk || entry.started || entry.has_port || mine.has_port || mine.started || mine.void_tk)
              slots_ok = 1'b0;
            if (kill_r && kill_2r && !entry.to_home &&
                ((entry.kind == TK_CLAIM && in_kill(kill_set_r, entry.group)) ||
                 (entry.kind == TK_GIVE && in_kill(kill_set_r, entry.target))))
              slots_ok = 1'b0;
            if (entry.to_home || entry.kind == TK_RELEASE) result = stat[b].home;
            else if (entry.kind == TK_CLAIM) result = group_owner(entry.group);
            else result = group_owner(entry.target);
            if (result != replay) replay_moved = 1'b1;
            replay = result;
          end
        end
      end
      if (u_mem.u_own.ret_r[b] && u_mem.u_own.ret_tk_r[b] == stat[b].ticket_next && !replay_moved)
        replay = stat[b].home;
    end

  end

  // ===========================================================================
  // Environment
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);

    if (i_job_valid && i_job_ready && !(kill_r && kill_set_r[i_job_group])) begin
      for (int i = 0; i < NUM_DESC; i++) begin
        if (i_job_desc_valid[i]) begin
          assume (owner_eq(stat[i_job_bank[i]].owner_final, group_owner(GROUP_W'(i_job_group))));
          assume (!stat[i_job_bank[i]].ticket_full);
          if (i_job_fast) assume (stat[i_job_bank[i]].quiet);
          for (int k = i + 1; k < NUM_DESC; k++)
          assume (!(i_job_desc_valid[k] && i_job_bank[k] == i_job_bank[i]));
        end
      end
    end

    if (i_op_valid && !(kill_r && kill_set_r[i_op_group])) begin
      assume (i_op_kind != 2'd3);
      assume (!stat[i_op_bank].ticket_full);
      if (i_op_kind == 2'(BOP_CLAIM))
        assume (stat[i_op_bank].owner_final.kind == OWN_FREE);
        else assume (owner_eq(stat[i_op_bank].owner_final, group_owner(GROUP_W'(i_op_group))));
    end
    assume (!(i_job_valid && i_job_ready && i_op_valid));

    for (int k = 0; k < NP; k++) assume (!(i_load[k] && i_drop[k]));

    // the front end hands a ring over only once the channel has it back
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_cap_own_valid[c] && i_cap_own_op[c] == 2'(COP_HAND)) assume (chan_home[c]);
    end

    // kill is a level with a fixed set of one or more groups, held until
    // acknowledged, then low for two cycles
    if (i_kill_valid) assume (i_kill_groups != '0);
    if (i_kill_valid && kill_r) assume (i_kill_groups == kill_set_r);
    if (kill_r && !i_kill_valid) assume (ack_seen_r);
    if (kill_2r && !kill_r) assume (!i_kill_valid);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // Links between the harness and the unit's input registers. They hold by
  // construction and are asserted so that the induction steps may use them.
  always_comb begin
    if (i_rst_n) begin
      p_link_kill :
      assert (u_mem.kill_q.valid == kill_r && u_mem.u_own.kill_seen_r == kill_2r &&
              (!kill_r || u_mem.kill_q.groups == NUM_GROUP'(kill_set_r)) &&
              !(kill_r && !kill_2r && (ack_seen_r || u_mem.u_own.ack_r)));
    end
  end

  for (genvar k = 0; k < NP; k++) begin : g_link
    always_comb begin
      if (i_rst_n) begin
        p_link_ctl :
        assert (u_mem.ctl_load_r[PORT_OF[k]] == load_r[k] && u_mem.ctl_drop_r[PORT_OF[k]] == drop_r[k] &&
                u_mem.ctl_desc_r[PORT_OF[k]].bank == BANK_W'(ctl_bank_r[k]));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // state 0 is ST_IDLE of the scalar path, whose enum the proof tool
      // cannot name from here
      p_link_scalar :
      assert (u_mem.u_scalar.state_r == 3'd0 ||
              (u_mem.u_scalar.req_r.debug == scl_debug_r &&
               (scl_debug_r || u_mem.u_scalar.req_r.group == GROUP_W'(scl_group_r))));
    end
  end

  for (genvar p = 0; p < NUM_SPORT; p++) begin : g_link_cap
    always_comb begin
      if (i_rst_n) begin
        p_link_capture :
        assert (u_mem.cap_hit_r[p] == (cap_valid_r[p] ? NUM_BANK'(1) << cap_bank_r[p] : '0) && u_mem.cap_r[p].bank == BANK_W'(cap_bank_r[p]) &&
                u_mem.cap_r[p].word == cap_word_r[p] && u_mem.cap_chan_r[p] == CHAN_W'(cap_chan_r[p]));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_link_idle :
      assert ((u_mem.ctl_load_r | u_mem.ctl_drop_r) == ((u_mem.ctl_load_r | u_mem.ctl_drop_r) & PORTS_IN_USE));
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    logic   [TICKET_W-1:0] next_stat;
    owner_t                owner;
    logic                  conn;
    logic   [ GROUP_W-1:0] conn_group;

    assign next_stat  = stat[b].ticket_next;
    assign owner      = stat[b].owner;
    assign conn       = u_mem.bank_conn[b];
    assign conn_group = u_mem.u_own.cgroup_r[b];

    // State properties hold from the first cycle after reset. Step
    // properties compare with the cycle before and start one cycle later.
    always_comb begin
      if (i_rst_n) begin
        // owner tags
        p_owner_kind : assert (owner.kind != 2'd3 && stat[b].owner_final.kind != 2'd3);
        p_home_kind : assert (stat[b].home.kind != OWN_GROUP && stat[b].home.kind != 2'd3);

        // tickets
        p_ticket_next : assert (next_stat == next_r[b]);
        p_ticket_bound : assert (used[b] <= TICKET_W'(MAX_TICKETS));
        p_quiet_final :
        assert (used[b] != '0 || u_mem.u_own.ret_r[b] || owner_eq(owner, stat[b].owner_final));

        // stream connection only for the serving job, on a bank its group owns
        p_conn_job :
        assert (!conn || (used[b] != '0 && current[b].kind == SK_JOB && current[b].started &&
                                      !current[b].void_tk && GROUP_W'(current[b].group) == conn_group));
        p_conn_owner : assert (!conn || owner_eq(owner, group_owner(conn_group)));
      end

      if (i_rst_n && rst_r) begin
        // serving steps
        p_serve_step : assert (serve[b] == serve_r[b] || serve[b] == serve_r[b] + 1'b1);
        p_serve_order : assert (serve[b] == serve_r[b] || skip_ok_r[b]);
        p_progress : assert (!owed_r[b] || serve[b] != serve_r[b] || take_r[b]);
        p_op_effect :
        assert (serve[b] == serve_r[b] || !op_served_r[b] || owner_eq(owner, op_owner_r[b]) ||
                (owner_eq(op_owner_r[b], op_home_r[b]) && op_home_r[b].kind == OWN_CHAN &&
                 stat[b].home.kind == OWN_FREE && owner.kind == OWN_FREE));

        // after a kill, the group owns no bank unless one was handed back
        p_kill_ack : assert (!(kill_ack && kill_owned_r[b]));
        p_kill_done :
        assert (!(after_kill_r && owned_by(kill_set_r, owner)) || handed_r[b][owner.id[1:0]] ||
                (ev_post[b].valid && ev_post[b].group == owner.id));
      end
    end

    // the shadow tickets match the unit's own, slot by slot
    for (genvar t = 0; t < MAX_TICKETS; t++) begin : g_slot
      logic [1:0] slot;
      shadow_t    mine;
      ticket_t    theirs;

      assign slot   = 2'(serve[b] + TICKET_W'(t));
      assign mine   = slot_r[b][slot];
      assign theirs = u_mem.u_own.tk_r[b][slot];

      always_comb begin
        if (i_rst_n && TICKET_W'(t) < used[b]) begin
          p_shadow_kind : assert (2'(theirs.kind) == 2'(mine.kind));
          p_shadow_group : assert (theirs.group == GROUP_W'(mine.group));
          p_shadow_target : assert (mine.kind == SK_JOB || theirs.target == GROUP_W'(mine.target));
          p_shadow_port :
          assert (mine.kind != SK_JOB ||
                  (theirs.has_port == mine.has_port && (mine.has_port || !mine.started) &&
                   (!mine.has_port || theirs.port == port_number(mine.port))));
          p_shadow_marks :
          assert (theirs.void_tk == mine.void_tk && theirs.to_home == mine.to_home &&
                  theirs.started == mine.started);
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        p_inv_free :
        assert ((owner.kind != OWN_FREE || owner.id == '0) &&
                (stat[b].owner_final.kind != OWN_FREE || stat[b].owner_final.id == '0) &&
                (stat[b].home.kind != OWN_FREE || stat[b].home.id == '0));
        p_inv_chan :
        assert ((owner.kind != OWN_CHAN || owner == stat[b].home) &&
                (stat[b].owner_final.kind != OWN_CHAN || stat[b].owner_final == stat[b].home));
        p_inv_final : assert (g_replay[b].replay == stat[b].owner_final);
        p_inv_jobs : assert (g_replay[b].replay_jobs);
        p_inv_slots : assert (g_replay[b].slots_ok);
        p_inv_ret :
        assert (!u_mem.u_own.ret_r[b] || (g_replay[b].ret_ahead <= used[b] &&
                                          (u_mem.u_own.ret_moved_r[b] || owner.kind == OWN_GROUP)));
        p_inv_ret_kill :
        assert (!u_mem.u_own.ret_r[b] || u_mem.u_own.ret_moved_r[b] ||
                (kill_r && owned_by(kill_set_r, owner)));
        p_inv_kill :
        assert (!(kill_r && kill_2r) ||
                ((!owned_by(kill_set_r, stat[b].owner_final) ||
                  (owner == stat[b].owner_final && used[b] == '0)) &&
                 !(conn && in_kill(kill_set_r, conn_group))));
        p_inv_acked :
        assert (!(kill_r && kill_2r && (ack_seen_r || u_mem.u_own.ack_r)) ||
                (!(u_mem.u_own.ret_r[b] && !u_mem.u_own.ret_moved_r[b]) &&
                 (!owned_by(kill_set_r, owner) ||
                  (owner == stat[b].owner_final && used[b] == '0 &&
                   (handed_r[b][owner.id[1:0]] || (ev_post[b].valid && ev_post[b].group == owner.id))))));
        p_inv_ret_head :
        assert (!u_mem.u_own.ret_r[b] || g_replay[b].ret_ahead != '0 || used[b] == '0 ||
                !u_mem.u_own.tk_r[b][serve[b][1:0]].started);
        p_inv_conn :
        assert (!conn || (u_mem.u_own.cport_r[b] == u_mem.u_own.tk_r[b][serve[b][1:0]].port &&
                          !(u_mem.u_own.ret_r[b] && g_replay[b].ret_ahead == '0)));
      end
    end

    // scalar access by the controller only on a bank that its group owns
    always_comb begin
      if (i_rst_n && rst_r && u_mem.scl.valid && u_mem.scl_grant[b] && u_mem.scl_bank == BANK_W'(b) &&
          !scl_debug_r) begin
        p_scalar_owner : assert (owner_eq(owner, group_owner(GROUP_W'(scl_group_r))));
      end
    end

    // capture write only from a sample port of the home channel
    for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
      logic from_home;
      always_comb begin
        from_home = 1'b0;
        for (int p = 0; p < NUM_SPORT; p++) begin
          if (cap_valid_r[p] && cap_bank_r[p] == 2'(b) && sub_of(
                  cap_word_r[p]
              ) == 2'(s) && owner_eq(
                  stat[b].home, '{kind: OWN_CHAN, id: GROUP_W'(cap_chan_r[p])}
              ))
            from_home = 1'b1;
        end
        if (i_rst_n && rst_r) begin
          p_capture_home : assert (!u_mem.cap_side[b][s].valid || from_home);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Concurrent repeats for simulation
  // ===========================================================================

`ifndef FORMAL
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // environment, checked on the testbench
  for (genvar i = 0; i < NUM_DESC; i++) begin : g_env_desc
    m_job_owner :
    assume property (job_take && i_job_desc_valid[i] |-> owner_eq(
        stat[i_job_bank[i]].owner_final, group_owner(GROUP_W'(i_job_group))
    ) && !stat[i_job_bank[i]].ticket_full && (!i_job_fast || stat[i_job_bank[i]].quiet));
  end
  m_op_owner :
  assume property (op_take |-> i_op_kind != 2'd3 && !stat[i_op_bank].ticket_full &&
                   ((i_op_kind == 2'(BOP_CLAIM)) ? stat[i_op_bank].owner_final.kind == OWN_FREE :
                    owner_eq(
      stat[i_op_bank].owner_final, group_owner(GROUP_W'(i_op_group))
  )));
  m_job_op_apart :
  assume property (!(i_job_valid && i_job_ready && i_op_valid));
  m_kill_group :
  assume property (i_kill_valid |-> i_kill_groups != '0 && (!kill_r || i_kill_groups == kill_set_r));
  m_kill_held :
  assume property ($fell(i_kill_valid) |-> ack_seen_r);
  m_kill_gap :
  assume property ($fell(i_kill_valid) |-> !i_kill_valid ##1 !i_kill_valid);
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_hand
    m_hand_home :
    assume property (i_cap_own_valid[c] && i_cap_own_op[c] == 2'(COP_HAND) |-> chan_home[c]);
  end

  // links between the harness and the unit
  s_link_kill :
  assert property (u_mem.kill_q.valid == kill_r && u_mem.u_own.kill_seen_r == kill_2r &&
                   (!kill_r || u_mem.kill_q.groups == NUM_GROUP'(kill_set_r)) &&
                   !(kill_r && !kill_2r && (ack_seen_r || u_mem.u_own.ack_r)));
  for (genvar k = 0; k < NP; k++) begin : g_link
    s_link_ctl :
    assert property (u_mem.ctl_load_r[PORT_OF[k]] == load_r[k] && u_mem.ctl_drop_r[PORT_OF[k]] == drop_r[k] &&
                     u_mem.ctl_desc_r[PORT_OF[k]].bank == BANK_W'(ctl_bank_r[k]));
  end
  s_link_idle :
  assert property ((u_mem.ctl_load_r | u_mem.ctl_drop_r) == ((u_mem.ctl_load_r | u_mem.ctl_drop_r) & PORTS_IN_USE));
  s_link_scalar :
  assert property (u_mem.u_scalar.state_r == 3'd0 ||
                   (u_mem.u_scalar.req_r.debug == scl_debug_r &&
                    (scl_debug_r || u_mem.u_scalar.req_r.group == GROUP_W'(scl_group_r))));
  for (genvar p = 0; p < NUM_SPORT; p++) begin : g_link_cap
    s_link_capture :
    assert property (u_mem.cap_hit_r[p] == (cap_valid_r[p] ? NUM_BANK'(1) << cap_bank_r[p] : '0) && u_mem.cap_r[p].bank == BANK_W'(cap_bank_r[p]) &&
                     u_mem.cap_r[p].word == cap_word_r[p] && u_mem.cap_chan_r[p] == CHAN_W'(cap_chan_r[p]));
  end

  for (genvar b = 0; b < NB; b++) begin : g_sva
    owner_t               owner;
    logic                 conn;
    logic   [GROUP_W-1:0] conn_group;
    logic                 skip_ok;
    logic                 op_serving;
    logic                 take;

    assign owner = stat[b].owner;
    assign conn = u_mem.bank_conn[b];
    assign conn_group = u_mem.u_own.cgroup_r[b];
    assign skip_ok    = used[b] != '0 &&
                        (current[b].kind != SK_JOB ||
                         (current[b].started && drop_hit[b]) ||
                         (!current[b].started && !load_hit[b] && (current[b].void_tk || !current[b].has_port)));
    assign op_serving = used[b] != '0 && current[b].kind != SK_JOB;
    assign take       = used[b] != '0 && current[b].kind == SK_JOB && current[b].has_port && !current[b].started &&
                        load_hit[b];

    s_owner_kind :
    assert property (owner.kind != 2'd3 && stat[b].owner_final.kind != 2'd3 &&
                     stat[b].home.kind inside {OWN_FREE, OWN_CHAN});
    s_ticket_next :
    assert property (stat[b].ticket_next == next_r[b]);
    s_ticket_bound :
    assert property (used[b] <= TICKET_W'(MAX_TICKETS));
    s_quiet_final :
    assert property (used[b] == '0 && !u_mem.u_own.ret_r[b] |-> owner_eq(
        owner, stat[b].owner_final
    ));
    s_serve_step :
    assert property ($changed(serve[b]) |-> serve[b] == $past(serve[b]) + 1'b1);
    s_serve_order :
    assert property (!skip_ok |=> $stable(serve[b]));
    s_progress :
    assert property (skip_ok ##1 ($stable(serve[b]) && !take) |=> $changed(serve[b]));
    s_op_effect :
    assert property (op_serving ##1 $changed(
        serve[b]
    ) |-> owner_eq(
        owner, $past(op_result(current[b], stat[b].home, kill_view))
    ) || (owner_eq($past(op_result(current[b], stat[b].home, kill_view)), $past(stat[b].home)) &&
          $past(stat[b].home.kind) == OWN_CHAN && stat[b].home.kind == OWN_FREE &&
          owner.kind == OWN_FREE));
    s_conn_job :
    assert property (conn |-> used[b] != '0 && current[b].kind == SK_JOB && current[b].started &&
                     !current[b].void_tk && GROUP_W'(current[b].group) == conn_group);
    s_conn_owner :
    assert property (conn |-> owner_eq(owner, group_owner(conn_group)));
    for (genvar t = 0; t < MAX_TICKETS; t++) begin : g_slot
      logic [1:0] slot;
      shadow_t    mine;
      ticket_t    theirs;

      assign slot   = 2'(serve[b] + TICKET_W'(t));
      assign mine   = slot_r[b][slot];
      assign theirs = u_mem.u_own.tk_r[b][slot];

      s_shadow :
      assert property (TICKET_W'(t) < used[b] |->
                       2'(theirs.kind) == 2'(mine.kind) && theirs.group == GROUP_W'(mine.group) &&
                       (mine.kind == SK_JOB || theirs.target == GROUP_W'(mine.target)) &&
                       (mine.kind != SK_JOB || (theirs.has_port == mine.has_port && (mine.has_port || !mine.started) &&
                        (!mine.has_port || theirs.port == port_number(mine.port)))) &&
                       theirs.void_tk == mine.void_tk && theirs.to_home == mine.to_home &&
                       theirs.started == mine.started);
    end
    // strengthening invariants of the proof
    s_inv_free :
    assert property ((owner.kind != OWN_FREE || owner.id == '0) &&
                     (stat[b].owner_final.kind != OWN_FREE || stat[b].owner_final.id == '0) &&
                     (stat[b].home.kind != OWN_FREE || stat[b].home.id == '0));
    s_inv_chan :
    assert property ((owner.kind != OWN_CHAN || owner == stat[b].home) &&
                     (stat[b].owner_final.kind != OWN_CHAN || stat[b].owner_final == stat[b].home));
    s_inv_final :
    assert property (g_replay[b].replay == stat[b].owner_final && g_replay[b].replay_jobs && g_replay[b].slots_ok);
    s_inv_ret :
    assert property (u_mem.u_own.ret_r[b] |-> g_replay[b].ret_ahead <= used[b] &&
                     (u_mem.u_own.ret_moved_r[b] || (owner.kind == OWN_GROUP && kill_r &&
                                                      owned_by(kill_set_r, owner))) &&
                     (g_replay[b].ret_ahead != '0 || used[b] == '0 ||
                      !u_mem.u_own.tk_r[b][serve[b][1:0]].started));
    s_inv_kill :
    assert property (kill_r && kill_2r |->
                     (!owned_by(kill_set_r, stat[b].owner_final) ||
                      (owner == stat[b].owner_final && used[b] == '0)) &&
                     !(conn && in_kill(kill_set_r, conn_group)));
    s_inv_acked :
    assert property (kill_r && kill_2r && (ack_seen_r || u_mem.u_own.ack_r) |->
                     !(u_mem.u_own.ret_r[b] && !u_mem.u_own.ret_moved_r[b]) &&
                     (!owned_by(kill_set_r, owner) ||
                      (owner == stat[b].owner_final && used[b] == '0 &&
                       (handed_r[b][owner.id[1:0]] || (ev_post[b].valid && ev_post[b].group == owner.id)))));
    s_inv_conn :
    assert property (conn |-> u_mem.u_own.cport_r[b] == u_mem.u_own.tk_r[b][serve[b][1:0]].port &&
                     !(u_mem.u_own.ret_r[b] && g_replay[b].ret_ahead == '0));
    s_kill_ack :
    assert property (kill_ack |-> $past(!owned_by(i_kill_groups, owner)));
    s_kill_done :
    assert property (after_kill_r && owned_by(kill_set_r, owner) |->
                     handed_r[b][owner.id[1:0]] || (ev_post[b].valid && ev_post[b].group == owner.id));
    s_scalar_owner :
    assert property (u_mem.scl.valid && u_mem.scl_grant[b] && u_mem.scl_bank == BANK_W'(b) && !scl_debug_r |->
                     owner_eq(
        owner, group_owner(GROUP_W'(scl_group_r))
    ));
    for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
      logic from_home;
      always_comb begin
        from_home = 1'b0;
        for (int p = 0; p < NUM_SPORT; p++) begin
          if (cap_valid_r[p] && cap_bank_r[p] == 2'(b) && sub_of(
                  cap_word_r[p]
              ) == 2'(s) && owner_eq(
                  stat[b].home, '{kind: OWN_CHAN, id: GROUP_W'(cap_chan_r[p])}
              ))
            from_home = 1'b1;
        end
      end
      s_capture_home :
      assert property (u_mem.cap_side[b][s].valid |-> from_home);
    end
  end
`endif

endmodule
