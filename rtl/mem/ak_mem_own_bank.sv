// =============================================================================
// ak_mem_own_bank.sv : next owner, tickets and connection of one bank
// =============================================================================

module ak_mem_own_bank
  import ak_pkg::*;
  import ak_mem_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    // State of the bank
    input owner_t                    i_owner,
    input owner_t                    i_final,
    input owner_t                    i_home,
    input logic    [   TICKET_W-1:0] i_next,
    input logic    [   TICKET_W-1:0] i_serve,
    input logic    [   TICKET_W-1:0] i_used,
    input ticket_t [MAX_TICKETS-1:0] i_tk,
    input logic                      i_ret,
    input logic    [   TICKET_W-1:0] i_ret_tk,
    input logic                      i_ret_moved,
    input logic                      i_conn,
    input logic    [     PORT_W-1:0] i_cport,
    input logic    [    GROUP_W-1:0] i_cgroup,

    // Port loads and drops, registered at the unit boundary
    input logic [NUM_PORT-1:0]             i_ctl_load,
    input logic [NUM_PORT-1:0]             i_ctl_drop,
    input logic [NUM_PORT-1:0][BANK_W-1:0] i_ctl_bank,
    input logic                            i_ctl_load_named,

    // Issue and kill decode
    input logic                                 i_kill_first,
    input logic     [NUM_GROUP-1:0]             i_kill_set,
    input logic                                 i_job_take,
    input logic     [  GROUP_W-1:0]             i_job_group,
    input logic                                 i_job_fast,
    input logic     [ NUM_DESC-1:0]             i_job_desc_valid,
    input logic     [ NUM_DESC-1:0][BANK_W-1:0] i_job_bank,
    input logic     [ NUM_DESC-1:0][  PORT_W:0] i_job_port,
    input logic                                 i_op_take,
    input bank_op_e                             i_op_kind,
    input logic     [   BANK_W-1:0]             i_op_bank,
    input logic     [  GROUP_W-1:0]             i_op_group,
    input logic     [  GROUP_W-1:0]             i_op_target,
    input logic                                 i_issue_named,

    // Capture rings and bank control register
    input cap_own_t [NUM_CHAN-1:0] i_cap_own,
    input logic                    i_reg_wr,
    input logic     [  BANK_W-1:0] i_reg_bank,
    input logic                    i_reg_bind,
    input logic     [  CHAN_W-1:0] i_reg_chan,

    // Next state
    output owner_t                     o_owner,
    output owner_t                     o_final,
    output owner_t                     o_home,
    output logic     [   TICKET_W-1:0] o_next,
    output logic     [   TICKET_W-1:0] o_serve,
    output ticket_t  [MAX_TICKETS-1:0] o_tk,
    output logic                       o_ret,
    output logic     [   TICKET_W-1:0] o_ret_tk,
    output logic                       o_ret_record,
    output logic                       o_op_served,
    output owner_t                     o_op_owner,
    output logic                       o_conn,
    output logic     [     PORT_W-1:0] o_cport,
    output logic                       o_conn_keep,
    output logic                       o_conn_new,
    output logic     [     PORT_W-1:0] o_cur_port,
    output ev_post_t                   o_ev,
    output logic                       o_cmd_load,
    output logic                       o_cmd_flush,
    output logic                       o_cmd_queued,
    output logic                       o_reg_ok
);

  localparam owner_t OWNER_FREE = '{kind: OWN_FREE, id: '0};

  always_comb begin
    logic          outstanding;
    logic    [1:0] cur_slot;
    ticket_t       cur;
    logic          loaded;
    logic          dropped;
    owner_t        new_owner;
    ticket_t       entry;
    logic          bind_free;
    logic          bound;
    logic          conn_load;
    logic          conn_drop;
    logic          cur_load;
    logic          cur_drop;
    logic          conn_hit;
    logic          cur_hit;

    o_owner      = i_owner;
    o_final      = i_final;
    o_home       = i_home;
    o_next       = i_next;
    o_serve      = i_serve;
    o_tk         = i_tk;
    o_ret        = i_ret;
    o_ret_tk     = i_ret_tk;
    o_ret_record = 1'b0;
    o_op_served  = 1'b0;
    o_op_owner   = '0;
    o_conn       = i_conn;
    o_cport      = i_cport;
    o_conn_keep  = 1'b0;
    o_conn_new   = 1'b0;
    o_ev         = '0;
    o_cmd_load   = 1'b0;
    o_cmd_flush  = 1'b0;
    o_reg_ok     = 1'b0;

    outstanding  = (i_next != i_serve);
    cur_slot     = i_serve[1:0];
    cur          = i_tk[cur_slot];
    loaded       = 1'b0;
    dropped      = 1'b0;
    new_owner    = OWNER_FREE;
    entry        = '0;

    // Port load and drop. Only the connected port and the port of the
    // serving ticket can act on the bank, so each is picked by its register
    // and the other ports are left to the a_ctl_match check.
    conn_load    = i_ctl_load[i_cport];
    conn_drop    = i_ctl_drop[i_cport];
    cur_load     = i_ctl_load[cur.port];
    cur_drop     = i_ctl_drop[cur.port];
    o_cur_port   = cur.port;
    conn_hit     = i_conn && (i_ctl_bank[i_cport] == BANK_W'(BANK));
    cur_hit      = outstanding && (cur.kind == TK_JOB) && (i_ctl_bank[cur.port] == BANK_W'(BANK));

    if (conn_hit && conn_load) begin
      o_cmd_load = 1'b1;
    end else if (cur_hit && cur_load && cur.has_port && !cur.started &&
                 !(i_conn && (i_cport == cur.port))) begin
      loaded                 = 1'b1;
      o_tk[cur_slot].started = 1'b1;
      if (!cur.void_tk && !i_kill_set[cur.group]) begin
        o_conn     = 1'b1;
        o_cport    = cur.port;
        o_cmd_load = 1'b1;
        o_conn_new = 1'b1;
      end
    end
    dropped = cur_hit && cur_drop && cur.started;
    if (conn_hit && conn_drop) begin
      o_conn      = 1'b0;
      o_cmd_flush = 1'b1;
      o_cmd_load  = 1'b0;
    end

    // Any port load that names the bank restarts its pipeline, also one
    // that is refused, which happens only for a void or killed job on a
    // drained bank. A load from any other port fails a_ctl_match.
    o_cmd_queued = i_ctl_load_named;

    // Serve the current ticket. An owed return takes the bank home only
    // while the aborted group still holds it under its old epoch, which is
    // the owner tag it had at the kill, unchanged since.
    if (i_ret && (i_serve == i_ret_tk)) begin
      if (!i_ret_moved) o_owner = i_home;
      o_ret = 1'b0;
    end else if (outstanding) begin
      case (cur.kind)
        TK_JOB: begin
          if (dropped || (!cur.started && !loaded && (cur.void_tk || !cur.has_port))) begin
            o_serve = i_serve + TICKET_W'(1);
          end
        end
        default: begin
          // The kill marks reach the ticket only in the next cycle, so in the
          // first kill cycle the serve also looks at the kill set itself
          if (cur.to_home || (cur.kind == TK_RELEASE) ||
              ((cur.kind == TK_CLAIM) && i_kill_set[cur.group]) ||
              ((cur.kind == TK_GIVE) && i_kill_set[cur.target]))
            new_owner = i_home;
          else if (cur.kind == TK_CLAIM) new_owner = group_owner(cur.group);
          else new_owner = group_owner(cur.target);
          o_owner     = new_owner;
          o_op_served = 1'b1;
          o_op_owner  = new_owner;
          o_serve     = i_serve + TICKET_W'(1);
          if (new_owner.kind == OWN_GROUP) begin
            o_ev.valid = 1'b1;
            o_ev.group = new_owner.id;
            o_ev.ev    = EV_BANK;
          end
        end
      endcase
    end

    o_conn_keep = i_conn && !(conn_hit && conn_drop);

    // Job issue, with the fast start
    for (int i = 0; i < NUM_DESC; i++) begin
      if (i_job_take && i_job_desc_valid[i] && (i_job_bank[i] == BANK_W'(BANK))) begin
        entry             = '0;
        entry.kind        = TK_JOB;
        entry.group       = i_job_group;
        entry.has_port    = i_job_port[i][PORT_W];
        entry.port        = i_job_port[i][PORT_W-1:0];
        entry.started     = i_job_fast && i_job_port[i][PORT_W];
        o_tk[i_next[1:0]] = entry;
        o_next            = i_next + TICKET_W'(1);
        if (entry.started) begin
          o_conn     = 1'b1;
          o_cport    = entry.port;
          o_cmd_load = 1'b1;
        end
      end
    end

    // Ownership operation issue
    if (i_op_take && (i_op_bank == BANK_W'(BANK))) begin
      entry        = '0;
      entry.group  = i_op_group;
      entry.target = i_op_target;
      case (i_op_kind)
        BOP_CLAIM: begin
          entry.kind = TK_CLAIM;
          o_final    = group_owner(i_op_group);
        end
        BOP_GIVE: begin
          // A give toward a group under kill is served as a release, as if
          // it had been served just before the kill
          entry.kind    = TK_GIVE;
          entry.to_home = i_kill_set[i_op_target];
          o_final       = i_kill_set[i_op_target] ? i_home : group_owner(i_op_target);
        end
        default: begin
          entry.kind = TK_RELEASE;
          o_final    = i_home;
        end
      endcase
      o_tk[i_next[1:0]] = entry;
      o_next            = i_next + TICKET_W'(1);
    end

    // First cycle of a kill
    if (i_kill_first) begin
      for (int t = 0; t < MAX_TICKETS; t++) begin
        if (TICKET_W'(t) < i_used) begin
          logic [1:0] slot;
          slot = 2'(i_serve + TICKET_W'(t));
          if ((i_tk[slot].kind == TK_JOB) && i_kill_set[i_tk[slot].group]) begin
            o_tk[slot].void_tk = 1'b1;
          end
          if (((i_tk[slot].kind == TK_CLAIM) && i_kill_set[i_tk[slot].group]) ||
              ((i_tk[slot].kind == TK_GIVE) && i_kill_set[i_tk[slot].target])) begin
            o_tk[slot].to_home = 1'b1;
          end
        end
      end
      if ((i_final.kind == OWN_GROUP) && i_kill_set[i_final.id]) begin
        o_final = i_home;
      end
      // A return is owed only for a bank that the group still holds after
      // this cycle's serve. A pending return of an earlier kill that still
      // holds keeps its earlier point.
      if ((o_owner.kind == OWN_GROUP) && i_kill_set[o_owner.id] && !(o_ret && !i_ret_moved)) begin
        o_ret_tk     = i_next;
        o_ret        = 1'b1;
        o_ret_record = 1'b1;
      end
      if (i_conn && i_kill_set[i_cgroup]) begin
        o_conn      = 1'b0;
        o_conn_keep = 1'b0;
        o_cmd_load  = 1'b0;
        o_cmd_flush = 1'b1;
      end
    end

    // Capture rings, which take no ticket. A bind needs a bank that is free
    // with nothing outstanding and no issue naming it in this cycle. The
    // issue is taken as named, without its kill check, so that the bind
    // decode stays off the kill lookup, and an issue of a killed group only
    // delays the bind by a cycle.
    bind_free = (i_owner.kind == OWN_FREE) && (i_final.kind == OWN_FREE) &&
                (i_home.kind == OWN_FREE) && !outstanding && !i_issue_named;
    bound = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      owner_t chan;
      chan.kind = OWN_CHAN;
      chan.id   = GROUP_W'(c);
      if (i_cap_own[c].valid) begin
        case (i_cap_own[c].op)
          COP_BIND: begin
            if (i_cap_own[c].banks[BANK] && bind_free && !bound) begin
              o_owner = chan;
              o_final = chan;
              o_home  = chan;
              bound   = 1'b1;
            end
          end
          COP_HAND: begin
            // A hand-over toward a group under kill is taken as a release to
            // home, as if it had been served just before the kill, so the ring
            // stays with its channel and no return is owed
            if (owner_eq(i_owner, chan) && !outstanding && !i_kill_set[i_cap_own[c].group]) begin
              o_owner    = group_owner(i_cap_own[c].group);
              o_final    = group_owner(i_cap_own[c].group);
              o_ev.valid = 1'b1;
              o_ev.group = i_cap_own[c].group;
              o_ev.ev    = EV_BANK;
            end
          end
          COP_UNBIND: begin
            // Compare with the next state, so that a release served or
            // issued in this cycle, which returns the bank to the old home,
            // is unbound as well
            if (owner_eq(i_home, chan)) begin
              o_home = OWNER_FREE;
              if (owner_eq(o_final, chan)) o_final = OWNER_FREE;
              if (owner_eq(o_owner, chan)) o_owner = OWNER_FREE;
            end
          end
          default: ;
        endcase
      end
    end

    // Bank control register
    if (i_reg_wr && (i_reg_bank == BANK_W'(BANK))) begin
      owner_t chan;
      chan.kind = OWN_CHAN;
      chan.id   = GROUP_W'(i_reg_chan);
      if (i_reg_bind) begin
        if (bind_free && !bound) begin
          o_owner  = chan;
          o_final  = chan;
          o_home   = chan;
          o_reg_ok = 1'b1;
        end
      end else if ((i_home.kind == OWN_CHAN) && owner_eq(i_owner, i_home) && !outstanding) begin
        o_owner  = OWNER_FREE;
        o_final  = OWNER_FREE;
        o_home   = OWNER_FREE;
        o_reg_ok = 1'b1;
      end
    end
  end

endmodule
