// =============================================================================
// ak_ctl_tcm.sv : ITCM, DTCM and their debug word port
// =============================================================================

module ak_ctl_tcm
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Fetch, 64 bits from the word holding the PC
    input  logic        i_fetch_en,
    input  logic [13:2] i_fetch_pc,
    output logic [63:0] o_fetch_data,
    output logic        o_itcm_steal,

    // DTCM for loads and stores
    input  logic              i_dtcm_en,
    input  logic              i_dtcm_we,
    input  logic [TCM_AW-1:0] i_dtcm_row,
    input  logic [  XLEN-1:0] i_dtcm_wdata,
    output logic [  XLEN-1:0] o_dtcm_rdata,
    input  logic              i_dtcm_rmw_next,
    output logic              o_dtcm_force,

    // Debug word port
    input  bus_req_t i_dbg_req,
    output bus_rsp_t o_dbg_rsp
);

  // Debug waits at most this many cycles before it takes a port
  localparam int unsigned DBG_PATIENCE = 8;

  // ===========================================================================
  // Debug request
  // ===========================================================================

  typedef enum logic [2:0] {
    DS_IDLE  = 3'd0,
    DS_READ  = 3'd1,
    DS_MERGE = 3'd2,
    DS_WRITE = 3'd3,
    DS_RESP  = 3'd4
  } dbg_state_e;

  dbg_state_e            dbg_state_r;
  logic                  dbg_itcm_r;
  logic                  dbg_err_r;
  logic                  dbg_write_r;
  logic       [     3:0] dbg_strobe_r;
  logic       [    11:0] dbg_word_r;
  logic       [XLEN-1:0] dbg_data_r;
  logic       [     3:0] dbg_wait_r;

  logic                  dbg_take;
  logic                  dbg_is_itcm;
  logic                  dbg_is_dtcm;
  logic                  dbg_wants;
  logic                  dbg_port_free;
  logic                  dbg_go;
  logic       [XLEN-1:0] dbg_rdata;
  logic       [XLEN-1:0] strobe_mask;

  assign dbg_take = i_rst_n && i_dbg_req.valid && dbg_state_r == DS_IDLE;
  assign dbg_is_itcm = (i_dbg_req.addr[19:14] == 6'h00);
  assign dbg_is_dtcm = (i_dbg_req.addr[19:13] == 7'b0001_000);
  assign dbg_wants = (dbg_state_r == DS_READ) || (dbg_state_r == DS_WRITE);

  assign o_itcm_steal = dbg_wants && dbg_itcm_r && dbg_wait_r >= 4'(DBG_PATIENCE);
  assign o_dtcm_force  = dbg_wants && !dbg_itcm_r && dbg_wait_r >= 4'(DBG_PATIENCE) &&
                         !i_dtcm_rmw_next;
  assign dbg_port_free = dbg_itcm_r ? (!i_fetch_en || o_itcm_steal) : (!i_dtcm_en || o_dtcm_force);
  assign dbg_go = dbg_wants && dbg_port_free;

  always_comb begin
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{dbg_strobe_r[b]}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbg_state_r <= DS_IDLE;
      dbg_wait_r  <= '0;
    end else begin
      if (dbg_wants && !dbg_go) begin
        if (dbg_wait_r != 4'hF) dbg_wait_r <= dbg_wait_r + 4'd1;
      end else begin
        dbg_wait_r <= '0;
      end

      case (dbg_state_r)
        DS_IDLE:
        if (dbg_take) begin
          if (!dbg_is_itcm && !dbg_is_dtcm) begin
            dbg_state_r <= DS_RESP;
          end else if (i_dbg_req.write && i_dbg_req.strobe == 4'hF) begin
            dbg_state_r <= DS_WRITE;
          end else begin
            dbg_state_r <= DS_READ;
          end
        end
        DS_READ:  if (dbg_go) dbg_state_r <= DS_MERGE;
        DS_MERGE: dbg_state_r <= dbg_write_r ? DS_WRITE : DS_RESP;
        DS_WRITE: if (dbg_go) dbg_state_r <= DS_RESP;
        default:  dbg_state_r <= DS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (dbg_take) begin
      dbg_itcm_r   <= dbg_is_itcm;
      dbg_err_r    <= !dbg_is_itcm && !dbg_is_dtcm;
      dbg_write_r  <= i_dbg_req.write;
      dbg_strobe_r <= i_dbg_req.strobe;
      dbg_word_r   <= i_dbg_req.addr[13:2];
      dbg_data_r   <= i_dbg_req.wdata;
    end else if (dbg_state_r == DS_MERGE) begin
      dbg_data_r <= dbg_write_r ? ((dbg_data_r & strobe_mask) | (dbg_rdata & ~strobe_mask))
                                : dbg_rdata;
    end
  end

  assign o_dbg_rsp.ready  = i_rst_n && dbg_state_r == DS_IDLE;
  assign o_dbg_rsp.rvalid = dbg_state_r == DS_RESP;
  assign o_dbg_rsp.rdata  = (dbg_err_r || dbg_write_r) ? '0 : dbg_data_r;
  assign o_dbg_rsp.err    = dbg_err_r;

  // ===========================================================================
  // ITCM, even and odd words
  // ===========================================================================

  logic [      11:0] fetch_word;
  logic [TCM_AW-1:0] even_row;
  logic [TCM_AW-1:0] odd_row;
  logic              even_ce;
  logic              odd_ce;
  logic              even_we;
  logic              odd_we;
  logic [  XLEN-1:0] even_rdata;
  logic [  XLEN-1:0] odd_rdata;
  logic              fetch_odd_r;
  logic              dbg_odd_r;
  logic              itcm_dbg;

  assign fetch_word = i_fetch_pc;
  assign itcm_dbg   = dbg_go && dbg_itcm_r;

  always_comb begin
    if (itcm_dbg) begin
      even_row = dbg_word_r[11:1];
      odd_row  = dbg_word_r[11:1];
      even_ce  = !dbg_word_r[0];
      odd_ce   = dbg_word_r[0];
      even_we  = (dbg_state_r == DS_WRITE);
      odd_we   = (dbg_state_r == DS_WRITE);
    end else begin
      even_row = TCM_AW'((13'(fetch_word) + 13'd1) >> 1);
      odd_row  = fetch_word[11:1];
      even_ce  = i_fetch_en;
      odd_ce   = i_fetch_en;
      even_we  = 1'b0;
      odd_we   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_en && !itcm_dbg) fetch_odd_r <= fetch_word[0];
    if (itcm_dbg) dbg_odd_r <= dbg_word_r[0];
  end

  ak_ram_sp #(
      .DEPTH(ITCM_ROWS),
      .WIDTH(XLEN)
  ) u_itcm_even (
      .i_clk  (i_clk),
      .i_ce   (even_ce),
      .i_we   (even_we),
      .i_addr (even_row),
      .i_wdata(dbg_data_r),
      .o_rdata(even_rdata)
  );

  ak_ram_sp #(
      .DEPTH(ITCM_ROWS),
      .WIDTH(XLEN)
  ) u_itcm_odd (
      .i_clk  (i_clk),
      .i_ce   (odd_ce),
      .i_we   (odd_we),
      .i_addr (odd_row),
      .i_wdata(dbg_data_r),
      .o_rdata(odd_rdata)
  );

  assign o_fetch_data = fetch_odd_r ? {even_rdata, odd_rdata} : {odd_rdata, even_rdata};

  // ===========================================================================
  // DTCM
  // ===========================================================================

  logic              dtcm_ce;
  logic              dtcm_we;
  logic [TCM_AW-1:0] dtcm_row;
  logic [  XLEN-1:0] dtcm_wdata;
  logic [  XLEN-1:0] dtcm_rdata;
  logic              dtcm_dbg;

  assign dtcm_dbg = dbg_go && !dbg_itcm_r;

  always_comb begin
    if (dtcm_dbg) begin
      dtcm_ce    = 1'b1;
      dtcm_we    = (dbg_state_r == DS_WRITE);
      dtcm_row   = dbg_word_r[TCM_AW-1:0];
      dtcm_wdata = dbg_data_r;
    end else begin
      dtcm_ce    = i_dtcm_en;
      dtcm_we    = i_dtcm_we;
      dtcm_row   = i_dtcm_row;
      dtcm_wdata = i_dtcm_wdata;
    end
  end

  ak_ram_sp #(
      .DEPTH(DTCM_ROWS),
      .WIDTH(XLEN)
  ) u_dtcm (
      .i_clk  (i_clk),
      .i_ce   (dtcm_ce),
      .i_we   (dtcm_we),
      .i_addr (dtcm_row),
      .i_wdata(dtcm_wdata),
      .o_rdata(dtcm_rdata)
  );

  assign o_dtcm_rdata = dtcm_rdata;
  assign dbg_rdata    = dbg_itcm_r ? (dbg_odd_r ? odd_rdata : even_rdata) : dtcm_rdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_dbg_one_port:
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dbg_go |-> !(dbg_itcm_r && i_fetch_en && !o_itcm_steal));
  a_dtcm_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dtcm_force |-> !i_dtcm_en);

endmodule
