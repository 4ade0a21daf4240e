// =============================================================================
// ak_cmac_strm.sv : stream read and write handshakes of a pass
// =============================================================================

module ak_cmac_strm
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    // Job and pass state
    input logic                  i_running,
    input logic                  i_pass,
    input logic  [NUM_CPORT-1:0] i_desc_valid,
    input logic                  i_killed,
    input logic                  i_cfg_err,
    input logic                  i_room,
    input logic                  i_mat_busy,
    input pass_e                 i_kind,
    input logic                  i_quad,
    input logic  [NUM_CPORT-1:0] i_rd_ports,
    input logic  [          1:0] i_wr_port,
    input logic  [          1:0] i_last_port,
    input logic  [          8:0] i_beat,
    input logic  [  COUNT_W-1:0] i_lag,
    input logic  [  COUNT_W-1:0] i_corr_lags,

    // Streams
    output strm_req_t [NUM_CPORT-1:0] o_strm_req,
    input  strm_rsp_t [NUM_CPORT-1:0] i_strm_rsp,

    // Output queue head
    input  logic      i_oq_valid,
    input  oq_entry_t i_oq_head,
    output logic      o_oq_pop,

    // Handshake results
    output logic   o_fault,
    output logic   o_stop,
    output logic   o_take,
    output logic   o_reserve,
    output logic   o_last_beat,
    output logic   o_wr_idle,
    output beat_t  o_take_beat,
    output cbeat_t o_rd_a,
    output cbeat_t o_rd_b
);

  // Port selects are two bits wide, so index 3 reads port D
  function automatic strm_rsp_t port_rsp(input strm_rsp_t [NUM_CPORT-1:0] rsp,
                                         input logic [1:0] port);
    return rsp[(port==2'd0)?0 : ((port==2'd1)?1 : 2)];
  endfunction

  // ===========================================================================
  // Read handshake
  // ===========================================================================

  logic                 go;
  logic                 all_valid;
  logic [          1:0] primary;
  logic [NUM_CPORT-1:0] rd_ready;

  always_comb begin
    o_fault = 1'b0;
    for (int p = 0; p < NUM_CPORT; p++) begin
      if (i_desc_valid[p] && i_strm_rsp[p].fault) begin
        o_fault = 1'b1;
      end
    end
  end

  assign o_stop = i_running && (i_killed || o_fault || i_cfg_err);

  assign go = i_pass && !o_stop && !i_mat_busy && i_room;

  always_comb begin
    all_valid = 1'b1;
    for (int p = 0; p < NUM_CPORT; p++) begin
      if (i_rd_ports[p] && !i_strm_rsp[p].rd_valid) begin
        all_valid = 1'b0;
      end
    end
    for (int p = 0; p < NUM_CPORT; p++) begin
      rd_ready[p] = go && i_rd_ports[p];
      for (int q = 0; q < NUM_CPORT; q++) begin
        if (q != p && i_rd_ports[q] && !i_strm_rsp[q].rd_valid) begin
          rd_ready[p] = 1'b0;
        end
      end
    end
  end

  assign o_take      = go && all_valid;
  assign o_last_beat = port_rsp(i_strm_rsp, i_last_port).rd_last;
  assign primary     = (i_kind == PK_FFT || i_kind == PK_MLOAD) ? i_last_port : 2'(CPORT_A);
  assign o_reserve   = o_take_beat.push || (i_kind == PK_MAT);

  always_comb begin
    o_take_beat       = '0;
    o_take_beat.valid = (i_kind != PK_SCAN) && (i_kind != PK_MLOAD);
    o_take_beat.mask  = port_rsp(i_strm_rsp, primary).rd_mask;
    o_take_beat.clear = i_beat == '0;
    o_take_beat.lane  = i_lag[1:0];
    case (i_kind)
      PK_FFT, PK_VMUL: begin
        o_take_beat.emit = 1'b1;
        o_take_beat.push = 1'b1;
      end
      PK_VSUM: begin
        o_take_beat.emit = 1'b1;
        if (i_quad) begin
          o_take_beat.lane = i_beat[1:0];
          o_take_beat.push = o_last_beat || (i_beat[1:0] == 2'd3);
        end else begin
          o_take_beat.lane = {i_beat[0], 1'b0};
          o_take_beat.push = o_last_beat || i_beat[0];
        end
      end
      PK_DOT: begin
        o_take_beat.emit   = o_last_beat;
        o_take_beat.result = o_last_beat;
      end
      PK_CORR: begin
        o_take_beat.emit = o_last_beat;
        o_take_beat.push = o_last_beat && ((i_lag[1:0] == 2'd3) || (i_lag == i_corr_lags - 1'b1));
      end
      default: ;
    endcase
  end

  assign o_rd_a = port_rsp(i_strm_rsp, primary).rd_data;
  assign o_rd_b = i_strm_rsp[CPORT_B].rd_data;

  // ===========================================================================
  // Write side
  // ===========================================================================

  assign o_oq_pop = i_running && i_oq_valid && (i_wr_port != WPORT_NONE) && port_rsp(
      i_strm_rsp, i_wr_port
  ).wr_ready;

  assign o_wr_idle = port_rsp(i_strm_rsp, i_wr_port).idle;

  always_comb begin
    for (int p = 0; p < NUM_CPORT; p++) begin
      o_strm_req[p].rd_ready = rd_ready[p];
      o_strm_req[p].wr_valid = i_running && i_oq_valid && (i_wr_port == 2'(p));
      o_strm_req[p].wr_mask  = i_oq_head.mask;
      o_strm_req[p].wr_data  = i_oq_head.data;
    end
  end

endmodule
