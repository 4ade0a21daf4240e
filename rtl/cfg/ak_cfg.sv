// =============================================================================
// ak_cfg.sv : APB4 subordinate, register routing and interrupts
// =============================================================================

module ak_cfg
  import ak_pkg::*;
  import ak_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 subordinate
    input  logic              i_apb_psel,
    input  logic              i_apb_penable,
    input  logic              i_apb_pwrite,
    input  logic [ADDR_W-1:0] i_apb_paddr,
    input  logic [      31:0] i_apb_pwdata,
    input  logic [       3:0] i_apb_pstrb,
    input  logic [       2:0] i_apb_pprot,
    output logic              o_apb_pready,
    output logic [      31:0] o_apb_prdata,
    output logic              o_apb_pslverr,

    // Controller register window
    input  bus_req_t i_ctl_reg_req,
    output bus_rsp_t o_ctl_reg_rsp,

    // ITCM and DTCM through the controller debug port
    output bus_req_t o_tcm_req,
    input  bus_rsp_t i_tcm_rsp,

    // Banks through the ak_mem debug scalar port
    output scalar_req_t o_bank_req,
    input  scalar_rsp_t i_bank_rsp,

    // Register owners
    output bus_req_t o_sched_req,
    input  bus_rsp_t i_sched_rsp,
    output bus_req_t o_dfe_req,
    input  bus_rsp_t i_dfe_rsp,
    output bus_req_t o_mem_req,
    input  bus_rsp_t i_mem_rsp,

    // Status and controls
    input  logic    [ TIME_W-1:0] i_time,
    input  logic    [NUM_IRQ-1:0] i_sched_irq,
    input  logic                  i_sched_quiet,
    input  logic                  i_dfe_overflow,
    input  logic                  i_dma_idle,
    output logic                  o_dma_stop,
    output logic    [NUM_CTX-1:0] o_post_mask,
    output bp_cfg_t               o_bp,
    output logic                  o_irq
);

  // ===========================================================================
  // Address decode
  // ===========================================================================

  function automatic region_e region_of(input logic [ADDR_W-1:0] addr);
    if (addr < ADDR_W'(ITCM_BYTES)) return RGN_TCM;
    if (addr >= DTCM_BASE && addr < DTCM_BASE + ADDR_W'(DTCM_BYTES)) return RGN_TCM;
    if (addr[ADDR_W-1:12] == REG_BASE[ADDR_W-1:12]) return RGN_REG;
    if (addr[ADDR_W-1:16] == BANK_BASE[ADDR_W-1:16]) return RGN_BANK;
    return RGN_NONE;
  endfunction

  function automatic dest_e dest_of(input logic [3:0] range);
    case (range)
      4'h0, 4'h3, 4'hB:                         return DST_LOCAL;
      4'h1, 4'h2, 4'h4, 4'h5, 4'h6, 4'h7, 4'h8: return DST_SCHED;
      4'h9:                                     return DST_DFE;
      4'hA:                                     return DST_MEM;
      default:                                  return DST_NONE;
    endcase
  endfunction

  // Register space takes whole-word writes only
  function automatic logic reg_refused(input logic [ADDR_W-1:0] addr, input logic write,
                                       input logic [3:0] strobe);
    return (addr[1:0] != 2'b00) || (region_of(addr) != RGN_REG) ||
        (dest_of(addr[11:8]) == DST_NONE) || (write && strobe != 4'hF);
  endfunction

  // ===========================================================================
  // Register engine, shared by the controller and APB
  // ===========================================================================

  typedef enum logic [1:0] {
    E_IDLE = 2'd0,
    E_REQ  = 2'd1,
    E_RSP  = 2'd2
  } eng_state_e;

  typedef enum logic [3:0] {
    A_IDLE     = 4'd0,
    A_TCM_REQ  = 4'd1,
    A_TCM_RSP  = 4'd2,
    A_BANK_REQ = 4'd3,
    A_BANK_RSP = 4'd4,
    A_REG      = 4'd5,
    A_REG_RSP  = 4'd6,
    A_DONE     = 4'd7
  } apb_state_e;

  eng_state_e              eng_state_r;
  logic                    eng_from_apb_r;
  dest_e                   eng_dest_r;
  bus_req_t                eng_req_r;
  logic                    eng_done_r;
  logic                    eng_err_r;
  logic       [  XLEN-1:0] eng_rdata_r;

  apb_state_e              apb_state_r;
  logic                    apb_write_r;
  logic       [ADDR_W-1:0] apb_addr_r;
  logic       [      31:0] apb_wdata_r;
  logic       [       3:0] apb_strb_r;
  logic                    apb_err_r;
  logic       [      31:0] apb_rdata_r;

  logic                    take_ctl;
  logic                    take_apb;
  bus_req_t                take_req;
  dest_e                   take_dest;
  logic                    take_refused;
  logic                    local_valid;
  logic                    local_err;
  logic       [  XLEN-1:0] local_rdata;
  bus_rsp_t                dest_rsp;

  // The controller goes first, but an APB access that waited through a
  // controller access is taken next, so that APB cannot be starved.
  logic                    apb_turn;

  assign apb_turn = (apb_state_r == A_REG) && eng_done_r && !eng_from_apb_r;
  assign take_ctl = i_rst_n && (eng_state_r == E_IDLE) && i_ctl_reg_req.valid && !apb_turn;
  assign take_apb = i_rst_n && (eng_state_r == E_IDLE) && (apb_state_r == A_REG) &&
                    (!i_ctl_reg_req.valid || apb_turn);

  always_comb begin
    if (take_ctl) begin
      take_req = i_ctl_reg_req;
    end else begin
      take_req.valid  = take_apb;
      take_req.write  = apb_write_r;
      take_req.addr   = apb_addr_r;
      take_req.strobe = apb_strb_r;
      take_req.wdata  = apb_wdata_r;
    end
    take_dest    = dest_of(take_req.addr[11:8]);
    take_refused = reg_refused(take_req.addr, take_req.write, take_req.strobe);
    local_valid  = (take_ctl || take_apb) && !take_refused && (take_dest == DST_LOCAL);
  end

  always_comb begin
    case (eng_dest_r)
      DST_SCHED: dest_rsp = i_sched_rsp;
      DST_DFE:   dest_rsp = i_dfe_rsp;
      default:   dest_rsp = i_mem_rsp;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_state_r    <= E_IDLE;
      eng_from_apb_r <= 1'b0;
      eng_dest_r     <= DST_LOCAL;
      eng_req_r      <= '0;
      eng_done_r     <= 1'b0;
      eng_err_r      <= 1'b0;
      eng_rdata_r    <= '0;
    end else begin
      eng_done_r <= 1'b0;
      case (eng_state_r)
        E_IDLE: begin
          if (take_ctl || take_apb) begin
            eng_from_apb_r <= take_apb;
            eng_dest_r     <= take_dest;
            eng_req_r      <= take_req;
            if (take_refused || take_dest == DST_LOCAL) begin
              eng_done_r  <= 1'b1;
              eng_err_r   <= take_refused || local_err;
              eng_rdata_r <= (take_refused || local_err) ? '0 : local_rdata;
            end else begin
              eng_state_r <= E_REQ;
            end
          end
        end
        E_REQ: begin
          if (dest_rsp.ready) eng_state_r <= E_RSP;
        end
        E_RSP: begin
          if (dest_rsp.rvalid) begin
            eng_state_r <= E_IDLE;
            eng_done_r  <= 1'b1;
            eng_err_r   <= dest_rsp.err;
            eng_rdata_r <= dest_rsp.err ? '0 : dest_rsp.rdata;
          end
        end
        default: eng_state_r <= E_IDLE;
      endcase
    end
  end

  always_comb begin
    o_sched_req       = eng_req_r;
    o_sched_req.valid = i_rst_n && (eng_state_r == E_REQ) && (eng_dest_r == DST_SCHED);
    o_dfe_req         = eng_req_r;
    o_dfe_req.valid   = i_rst_n && (eng_state_r == E_REQ) && (eng_dest_r == DST_DFE);
    o_mem_req         = eng_req_r;
    o_mem_req.valid   = i_rst_n && (eng_state_r == E_REQ) && (eng_dest_r == DST_MEM);
  end

  assign o_ctl_reg_rsp.ready  = i_rst_n && (eng_state_r == E_IDLE) && !apb_turn;
  assign o_ctl_reg_rsp.rvalid = i_rst_n && eng_done_r && !eng_from_apb_r;
  assign o_ctl_reg_rsp.rdata  = eng_rdata_r;
  assign o_ctl_reg_rsp.err    = eng_err_r;

  // ===========================================================================
  // Local registers
  // ===========================================================================

  logic [NUM_IRQ-1:0] irq_set;

  always_comb begin
    irq_set               = i_sched_irq;
    irq_set[IRQ_OVERFLOW] = i_sched_irq[IRQ_OVERFLOW] | i_dfe_overflow;
  end

  ak_cfg_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (local_valid),
      .i_write      (take_req.write),
      .i_addr       (take_req.addr[11:0]),
      .i_wdata      (take_req.wdata),
      .o_err        (local_err),
      .o_rdata      (local_rdata),
      .i_time       (i_time),
      .i_irq_set    (irq_set),
      .i_sched_quiet(i_sched_quiet),
      .i_dma_idle   (i_dma_idle),
      .o_dma_stop   (o_dma_stop),
      .o_post_mask  (o_post_mask),
      .o_bp         (o_bp),
      .o_irq        (o_irq)
  );

  // ===========================================================================
  // APB transfer
  // ===========================================================================

  logic apb_start;
  assign apb_start = i_apb_psel && i_apb_penable && (apb_state_r == A_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= A_IDLE;
      apb_write_r <= 1'b0;
      apb_addr_r  <= '0;
      apb_wdata_r <= '0;
      apb_strb_r  <= '0;
      apb_err_r   <= 1'b0;
      apb_rdata_r <= '0;
    end else begin
      case (apb_state_r)
        A_IDLE: begin
          if (apb_start) begin
            apb_write_r <= i_apb_pwrite;
            apb_addr_r  <= i_apb_paddr;
            apb_wdata_r <= i_apb_pwdata;
            apb_strb_r  <= i_apb_pwrite ? i_apb_pstrb : 4'hF;
            apb_err_r   <= 1'b0;
            apb_rdata_r <= '0;
            if (i_apb_paddr[1:0] != 2'b00) begin
              apb_err_r   <= 1'b1;
              apb_state_r <= A_DONE;
            end else begin
              case (region_of(
                  i_apb_paddr
              ))
                RGN_TCM:  apb_state_r <= A_TCM_REQ;
                RGN_BANK: apb_state_r <= A_BANK_REQ;
                RGN_REG:  apb_state_r <= A_REG;
                default: begin
                  apb_err_r   <= 1'b1;
                  apb_state_r <= A_DONE;
                end
              endcase
            end
          end
        end
        A_TCM_REQ:  if (i_tcm_rsp.ready) apb_state_r <= A_TCM_RSP;
        A_TCM_RSP: begin
          if (i_tcm_rsp.rvalid) begin
            apb_err_r   <= i_tcm_rsp.err;
            apb_rdata_r <= (i_tcm_rsp.err || apb_write_r) ? '0 : i_tcm_rsp.rdata;
            apb_state_r <= A_DONE;
          end
        end
        A_BANK_REQ: if (i_bank_rsp.ready) apb_state_r <= A_BANK_RSP;
        A_BANK_RSP: begin
          if (i_bank_rsp.rvalid) begin
            apb_err_r   <= i_bank_rsp.deny;
            apb_rdata_r <= (i_bank_rsp.deny || apb_write_r) ? '0 : i_bank_rsp.rdata;
            apb_state_r <= A_DONE;
          end
        end
        A_REG:      if (take_apb) apb_state_r <= A_REG_RSP;
        A_REG_RSP: begin
          if (eng_done_r && eng_from_apb_r) begin
            apb_err_r   <= eng_err_r;
            apb_rdata_r <= apb_write_r ? '0 : eng_rdata_r;
            apb_state_r <= A_DONE;
          end
        end
        default:    apb_state_r <= A_IDLE;
      endcase
    end
  end

  // PREADY is held low in the cycle in which reset is sampled, so that no
  // transfer completes at the reset edge.
  logic apb_done;

  assign apb_done      = i_rst_n && (apb_state_r == A_DONE);
  assign o_apb_pready  = apb_done;
  assign o_apb_prdata  = apb_done ? apb_rdata_r : '0;
  assign o_apb_pslverr = apb_done && apb_err_r;

  // ===========================================================================
  // Memory windows
  // ===========================================================================

  always_comb begin
    o_tcm_req.valid = i_rst_n && (apb_state_r == A_TCM_REQ);
    o_tcm_req.write = apb_write_r;
    o_tcm_req.addr = apb_addr_r;
    o_tcm_req.strobe = apb_strb_r;
    o_tcm_req.wdata = apb_wdata_r;

    o_bank_req.valid = i_rst_n && (apb_state_r == A_BANK_REQ);
    o_bank_req.write = apb_write_r;
    o_bank_req.strobe = apb_strb_r;
    o_bank_req.bank = apb_addr_r[15:12];
    o_bank_req.word = apb_addr_r[11:2];
    o_bank_req.wdata = apb_wdata_r;
    o_bank_req.debug = 1'b1;
    o_bank_req.group = '0;
  end

  // Protection and the wait indication are not used
  logic unused;
  assign unused = ^{i_apb_pprot, i_bank_rsp.wait_handover};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Sampled i_rst_n keeps the start edge out of a one-cycle reset, which
  // disable iff misses when the reset is driven at the clock edge
  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_apb_pready |=> !o_apb_pready);
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pready |-> i_apb_psel && i_apb_penable);
  a_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_sched_req.valid, o_dfe_req.valid, o_mem_req.valid}
  ) && $onehot0(
      {o_tcm_req.valid, o_bank_req.valid}
  ));
  // at most one controller request is open, and each gets one answer
  logic [1:0] ctl_open_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ctl_open_r <= '0;
    else ctl_open_r <= ctl_open_r + 2'(take_ctl) - 2'(o_ctl_reg_rsp.rvalid);
  end
  // window answers only come to an open request
  a_tcm_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tcm_rsp.rvalid |-> apb_state_r == A_TCM_RSP);
  a_bank_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_rsp.rvalid |-> apb_state_r == A_BANK_RSP);
  a_ctl_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctl_open_r <= 2'd1 && (o_ctl_reg_rsp.rvalid -> ctl_open_r == 2'd1));
`endif

endmodule
