// =============================================================================
// ak_ctl_mem.sv : memory stage, DTCM port and bus accesses
// =============================================================================

module ak_ctl_mem
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Instruction in MEM
    input mem_t                            i_mem,
    input logic [NUM_CTX-1:0][GROUP_W-1:0] i_group,
    input logic [NUM_CTX-1:0]              i_gone,
    input logic                            i_bus_enter,

    // DTCM access from EX
    input logic              i_ex_dtcm,
    input logic              i_ex_dtcm_we,
    input logic [TCM_AW-1:0] i_ex_dtcm_row,
    input logic [  XLEN-1:0] i_ex_dtcm_data,

    // DTCM port
    output logic              o_dtcm_en,
    output logic              o_dtcm_we,
    output logic [TCM_AW-1:0] o_dtcm_row,
    output logic [  XLEN-1:0] o_dtcm_wdata,
    input  logic [  XLEN-1:0] i_dtcm_rdata,

    // Bank and register window
    output scalar_req_t o_scalar_req,
    input  scalar_rsp_t i_scalar_rsp,
    output bus_req_t    o_reg_req,
    input  bus_rsp_t    i_reg_rsp,

    // Bus status
    output logic o_mem_wait,
    output logic o_mem_evt,
    output logic o_mem_retry,
    output logic o_mem_dead,

    // Result
    output logic [XLEN-1:0] o_value,
    output logic [XLEN-1:0] o_strobe_mask
);

  // ===========================================================================
  // DTCM port
  // ===========================================================================

  // A sub-word store writes the merged word in MEM. It goes ahead of EX,
  // which the pipeline holds for that cycle.
  logic rmw;

  assign rmw = i_mem.valid && i_mem.kind == M_RMW;

  always_comb begin
    for (int b = 0; b < 4; b++) o_strobe_mask[8*b+:8] = {8{i_mem.strobe[b]}};
  end

  always_comb begin
    if (rmw) begin
      o_dtcm_en    = 1'b1;
      o_dtcm_we    = 1'b1;
      o_dtcm_row   = i_mem.addr[12:2];
      o_dtcm_wdata = (i_mem.wdata & o_strobe_mask) | (i_dtcm_rdata & ~o_strobe_mask);
    end else begin
      o_dtcm_en    = i_ex_dtcm;
      o_dtcm_we    = i_ex_dtcm_we;
      o_dtcm_row   = i_ex_dtcm_row;
      o_dtcm_wdata = i_ex_dtcm_data;
    end
  end

  // ===========================================================================
  // Bank and register window access
  // ===========================================================================

  typedef enum logic [1:0] {
    BUS_IDLE = 2'd0,
    BUS_REQ  = 2'd1,
    BUS_WAIT = 2'd2,
    BUS_DONE = 2'd3
  } bus_state_e;

  bus_state_e            state_r;
  logic                  dead_r;
  logic       [XLEN-1:0] rdata_r;
  logic                  deny_r;
  logic                  handover_r;
  logic                  err_r;
  logic                  ready;
  logic                  rvalid;

  always_comb begin
    o_scalar_req        = '0;
    o_scalar_req.valid  = i_rst_n && state_r == BUS_REQ && !i_mem.bus_reg && !i_gone[i_mem.ctx];
    o_scalar_req.write  = i_mem.write;
    o_scalar_req.strobe = 4'hF;
    o_scalar_req.bank   = i_mem.addr[15:12];
    o_scalar_req.word   = i_mem.addr[11:2];
    o_scalar_req.wdata  = i_mem.wdata;
    o_scalar_req.debug  = 1'b0;
    o_scalar_req.group  = i_group[i_mem.ctx];

    o_reg_req           = '0;
    o_reg_req.valid     = i_rst_n && state_r == BUS_REQ && i_mem.bus_reg && !i_gone[i_mem.ctx];
    o_reg_req.write     = i_mem.write;
    o_reg_req.addr      = i_mem.addr;
    o_reg_req.strobe    = 4'hF;
    o_reg_req.wdata     = i_mem.wdata;
  end

  assign ready  = i_mem.bus_reg ? i_reg_rsp.ready : i_scalar_rsp.ready;
  assign rvalid = i_mem.bus_reg ? i_reg_rsp.rvalid : i_scalar_rsp.rvalid;

  // A request of a parked context that has not been accepted is withdrawn
  // and the access is squashed. One already accepted has taken effect, so it
  // runs to its response and retires.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BUS_IDLE;
      dead_r  <= 1'b0;
    end else begin
      case (state_r)
        BUS_IDLE: if (i_bus_enter) state_r <= BUS_REQ;
        BUS_REQ: begin
          if (i_gone[i_mem.ctx]) begin
            state_r <= BUS_DONE;
            dead_r  <= 1'b1;
          end else if (ready) begin
            state_r <= rvalid ? BUS_DONE : BUS_WAIT;
          end
        end
        BUS_WAIT: if (rvalid) state_r <= BUS_DONE;
        default:  state_r <= i_bus_enter ? BUS_REQ : BUS_IDLE;
      endcase
      if (i_bus_enter) dead_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rvalid && (state_r == BUS_WAIT || (state_r == BUS_REQ && ready && !i_gone[i_mem.ctx]))) begin
      rdata_r    <= i_mem.bus_reg ? i_reg_rsp.rdata : i_scalar_rsp.rdata;
      deny_r     <= !i_mem.bus_reg && i_scalar_rsp.deny;
      handover_r <= !i_mem.bus_reg && i_scalar_rsp.wait_handover;
      err_r      <= i_mem.bus_reg && i_reg_rsp.err;
    end
  end

  // A withdrawn access, and a fault or retry answered to a parked context,
  // leave MEM without retiring and without an event
  logic bus;
  logic bus_done;
  logic refused;

  assign bus         = i_mem.valid && i_mem.kind == M_BUS;
  assign bus_done    = state_r == BUS_DONE;
  assign refused     = deny_r || handover_r || err_r;
  assign o_mem_wait  = bus && !bus_done;
  assign o_mem_dead  = dead_r || (i_gone[i_mem.ctx] && refused);
  assign o_mem_evt   = i_rst_n && bus && bus_done && !dead_r && !i_gone[i_mem.ctx] && refused;
  assign o_mem_retry = !i_mem.bus_reg && handover_r && !deny_r;

  // ===========================================================================
  // Result
  // ===========================================================================

  logic [XLEN-1:0] word;
  logic [    15:0] shifted;
  logic [XLEN-1:0] load;
  logic [    63:0] product;

  assign word    = (i_mem.kind == M_BUS) ? rdata_r : i_dtcm_rdata;
  assign shifted = 16'(word >> (8 * i_mem.addr[1:0]));

  always_comb begin
    case (i_mem.funct3)
      3'b000:  load = {{24{shifted[7]}}, shifted[7:0]};
      3'b001:  load = {{16{shifted[15]}}, shifted[15:0]};
      3'b100:  load = {24'h0, shifted[7:0]};
      3'b101:  load = {16'h0, shifted[15:0]};
      default: load = word;
    endcase

    product = 64'($signed(i_mem.partial[0])) + (64'($signed(i_mem.partial[1])) << 16) +
        (64'($signed(i_mem.partial[2])) << 16) + (64'($signed(i_mem.partial[3])) << 32);

    case (i_mem.kind)
      M_LOAD, M_BUS: o_value = load;
      M_MUL:         o_value = (i_mem.funct3[1:0] == 2'b00) ? product[31:0] : product[63:32];
      default:       o_value = i_mem.result;
    endcase
  end

  // The stage record is passed whole, and only some fields are needed here
  logic unused_stage_fields;

  assign unused_stage_fields = ^i_mem;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Sampled i_rst_n keeps the start edge of the held checks out of a
  // one-cycle reset, which disable iff misses when the reset is driven at the
  // clock edge
  // A request is withdrawn only when its context is parked
  a_scalar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_scalar_req.valid && !i_scalar_rsp.ready |=> i_gone[i_mem.ctx] || $stable(
      o_scalar_req
  ));
  a_reg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_reg_req.valid && !i_reg_rsp.ready |=> i_gone[i_mem.ctx] || $stable(
      o_reg_req
  ));
  a_withdrawn_unanswered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dead_r && state_r == BUS_DONE |-> !rvalid);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus_enter |-> state_r == BUS_IDLE || state_r == BUS_DONE);

endmodule
