// =============================================================================
// ak_mem_scalar.sv : controller and APB word access to the banks
// =============================================================================

module ak_mem_scalar
  import ak_pkg::*;
  import ak_mem_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requesters, the controller first
    input  scalar_req_t i_ctl_req,
    output scalar_rsp_t o_ctl_rsp,
    input  scalar_req_t i_dbg_req,
    output scalar_rsp_t o_dbg_rsp,

    // Ownership
    input bank_stat_t [BANKS-1:0] i_bank_stat,

    // Bank access
    output side_t               o_scl,
    output logic  [ BANK_W-1:0] o_scl_bank,
    input  logic                i_grant,
    input  logic                i_rvalid,
    input  logic  [CWORD_W-1:0] i_rdata
);

  // Bank numbers are decoded on the bits that BANKS needs
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CHECK  = 3'd1,
    ST_READ   = 3'd2,
    ST_RDWAIT = 3'd3,
    ST_WRITE  = 3'd4,
    ST_RESP   = 3'd5
  } state_e;

  state_e                    state_r;
  logic                      from_dbg_r;
  scalar_req_t               req_r;
  logic        [CWORD_W-1:0] data_r;
  logic                      deny_r;
  logic                      wait_r;

  logic                      take_ctl;
  logic                      take_dbg;
  owner_t                    group;
  logic                      owner_ok;
  logic                      final_ok;
  logic        [CWORD_W-1:0] merged;

  assign take_ctl = i_rst_n && (state_r == ST_IDLE) && i_ctl_req.valid;
  assign take_dbg = i_rst_n && (state_r == ST_IDLE) && !i_ctl_req.valid && i_dbg_req.valid;
  assign group    = group_owner(req_r.group);
  assign owner_ok = req_r.debug || owner_eq(i_bank_stat[req_r.bank[BANK_SEL_W-1:0]].owner, group);
  assign final_ok = owner_eq(i_bank_stat[req_r.bank[BANK_SEL_W-1:0]].owner_final, group);

  // Partial strobes merge the new bytes into the word just read
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = req_r.strobe[i] ? req_r.wdata[8*i+:8] : i_rdata[8*i+:8];
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      from_dbg_r <= 1'b0;
      deny_r     <= 1'b0;
      wait_r     <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (take_ctl || take_dbg) begin
            state_r    <= ST_CHECK;
            from_dbg_r <= take_dbg;
            deny_r     <= 1'b0;
            wait_r     <= 1'b0;
          end
        end
        ST_CHECK: begin
          if (!owner_ok) begin
            state_r <= ST_RESP;
            if (final_ok) wait_r <= 1'b1;
            else deny_r <= 1'b1;
          end else if (req_r.write && (req_r.strobe == 4'hF)) begin
            state_r <= ST_WRITE;
          end else begin
            state_r <= ST_READ;
          end
        end

        // The owner is checked again in the access cycle, because a release
        // or give can be served while the access waits for its sub-bank.
        ST_READ, ST_WRITE: begin
          if (!owner_ok) begin
            state_r <= ST_RESP;
            if (final_ok) wait_r <= 1'b1;
            else deny_r <= 1'b1;
          end else if (i_grant) begin
            state_r <= (state_r == ST_READ) ? ST_RDWAIT : ST_RESP;
          end
        end
        ST_RDWAIT: if (i_rvalid) state_r <= req_r.write ? ST_WRITE : ST_RESP;
        ST_RESP:   state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_ctl) req_r <= i_ctl_req;
    else if (take_dbg) req_r <= i_dbg_req;
    if ((state_r == ST_CHECK) && req_r.write) data_r <= req_r.wdata;
    if ((state_r == ST_RDWAIT) && i_rvalid) data_r <= req_r.write ? merged : i_rdata;
  end

  // ===========================================================================
  // Bank access and responses
  // ===========================================================================

  always_comb begin
    o_scl       = '0;
    o_scl.valid = ((state_r == ST_READ) || (state_r == ST_WRITE)) && owner_ok;
    o_scl.write = (state_r == ST_WRITE);
    o_scl.sub   = sub_of(req_r.word);
    o_scl.row   = req_r.word[WORD_AW-1:2];
    o_scl.data  = data_r;
    o_scl_bank  = req_r.bank;
  end

  always_comb begin
    o_ctl_rsp               = '0;
    o_dbg_rsp               = '0;
    o_ctl_rsp.ready         = i_rst_n && (state_r == ST_IDLE);
    o_dbg_rsp.ready         = i_rst_n && (state_r == ST_IDLE) && !i_ctl_req.valid;
    o_ctl_rsp.rvalid        = (state_r == ST_RESP) && !from_dbg_r;
    o_dbg_rsp.rvalid        = (state_r == ST_RESP) && from_dbg_r;
    o_ctl_rsp.rdata         = (deny_r || wait_r || req_r.write) ? '0 : data_r;
    o_dbg_rsp.rdata         = req_r.write ? '0 : data_r;
    o_ctl_rsp.deny          = deny_r;
    o_ctl_rsp.wait_handover = wait_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_req;
  assign unused_req = req_r.valid;

`ifndef SYNTHESIS
  // Sampled i_rst_n keeps the start edge out of a one-cycle reset
  a_dbg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_dbg_req.valid && !o_dbg_rsp.ready |=> i_dbg_req.valid);
  a_one_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ctl_rsp.rvalid && o_dbg_rsp.rvalid));
  a_no_stray_rvalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> state_r == ST_RDWAIT);
`endif

endmodule
