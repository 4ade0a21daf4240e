// =============================================================================
// ak_top.sv : Angklung-BBP top level
// =============================================================================

module ak_top
  import ak_pkg::*;
(
  // Clock and reset
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  // Sample ports
  input  logic [NUM_SPORT-1:0]            i_sample_valid,
  input  logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_i,
  input  logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_q,

  // Gain words
  output logic [NUM_GAIN-1:0][GAIN_W-1:0] o_gain_word,
  output logic                            o_gain_strobe,

  // APB4 subordinate
  input  logic                            i_apb_psel,
  input  logic                            i_apb_penable,
  input  logic                            i_apb_pwrite,
  input  logic [ADDR_W-1:0]               i_apb_paddr,
  input  logic [31:0]                     i_apb_pwdata,
  input  logic [3:0]                      i_apb_pstrb,
  input  logic [2:0]                      i_apb_pprot,
  output logic                            o_apb_pready,
  output logic [31:0]                     o_apb_prdata,
  output logic                            o_apb_pslverr,

  // AXI4 manager, write address
  output logic                            o_axi_awvalid,
  input  logic                            i_axi_awready,
  output logic [3:0]                      o_axi_awid,
  output logic [31:0]                     o_axi_awaddr,
  output logic [7:0]                      o_axi_awlen,
  output logic [2:0]                      o_axi_awsize,
  output logic [1:0]                      o_axi_awburst,

  // AXI4 manager, write data
  output logic                            o_axi_wvalid,
  input  logic                            i_axi_wready,
  output logic [127:0]                    o_axi_wdata,
  output logic [15:0]                     o_axi_wstrb,
  output logic                            o_axi_wlast,

  // AXI4 manager, write response
  input  logic                            i_axi_bvalid,
  output logic                            o_axi_bready,
  input  logic [3:0]                      i_axi_bid,
  input  logic [1:0]                      i_axi_bresp,

  // AXI4 manager, read address
  output logic                            o_axi_arvalid,
  input  logic                            i_axi_arready,
  output logic [3:0]                      o_axi_arid,
  output logic [31:0]                     o_axi_araddr,
  output logic [7:0]                      o_axi_arlen,
  output logic [2:0]                      o_axi_arsize,
  output logic [1:0]                      o_axi_arburst,

  // AXI4 manager, read data
  input  logic                            i_axi_rvalid,
  output logic                            o_axi_rready,
  input  logic [3:0]                      i_axi_rid,
  input  logic [127:0]                    i_axi_rdata,
  input  logic [1:0]                      i_axi_rresp,
  input  logic                            i_axi_rlast,

  // Interrupt
  output logic                            o_irq
);

  // Units built in this release, for the controller's illegal-job check
  localparam logic CMAC0_BUILT = 1'b1;
  localparam logic CMAC1_BUILT = 1'b1;
  localparam logic CALU_BUILT = 1'b1;
  localparam logic VIT_BUILT = 1'b1;
  localparam logic BIT_BUILT = 1'b1;
  localparam logic DMA_BUILT = 1'b1;
  localparam logic [NUM_UNIT-1:0] UNITS_BUILT = {
    DMA_BUILT, BIT_BUILT, VIT_BUILT, CALU_BUILT, CMAC1_BUILT, CMAC0_BUILT
  };

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Controller and scheduler
  ctl2sched_t                                 ctl_to_sched;
  sched2ctl_t                                 sched_to_ctl;
  abort_req_t                                 ctl_abort;
  fault_rec_t  [     NUM_CTX-1:0]             fault_rec;
  kill_t                                      kill;
  logic        [NUM_KILL_ACK-1:0]             kill_ack;
  logic                                       ctl_kill_ack;
  logic                                       mem_kill_ack;
  logic                                       cpl_valid;
  cpl_t                                       cpl;

  // Jobs
  logic        [    NUM_UNIT-1:0]             job_valid;
  job_t                                       job;
  logic        [    NUM_UNIT-1:0]             job_ready;
  logic        [    NUM_UNIT-1:0]             unit_idle;
  logic        [    NUM_UNIT-1:0]             unit_cpl_valid;
  cpl_t        [    NUM_UNIT-1:0]             unit_cpl;
  logic        [    NUM_UNIT-1:0]             unit_cpl_ready;

  // Banks
  own_op_t                                    own_op;
  bank_stat_t  [    NUM_BANK-1:0]             bank_stat;
  ev_post_t    [    NUM_BANK-1:0]             mem_ev;
  strm_req_t   [    NUM_PORT-1:0]             strm_req;
  strm_rsp_t   [    NUM_PORT-1:0]             strm_rsp;
  strm_ctl_t   [    NUM_PORT-1:0]             strm_ctl;
  scalar_req_t                                ctl_scalar_req;
  scalar_rsp_t                                ctl_scalar_rsp;
  scalar_req_t                                dbg_scalar_req;
  scalar_rsp_t                                dbg_scalar_rsp;

  // Register buses
  bus_req_t                                   ctl_reg_req;
  bus_rsp_t                                   ctl_reg_rsp;
  bus_req_t                                   tcm_req;
  bus_rsp_t                                   tcm_rsp;
  bus_req_t                                   sched_reg_req;
  bus_rsp_t                                   sched_reg_rsp;
  bus_req_t                                   dfe_reg_req;
  bus_rsp_t                                   dfe_reg_rsp;
  bus_req_t                                   mem_reg_req;
  bus_rsp_t                                   mem_reg_rsp;

  // Status between the scheduler, front end and configuration
  logic        [      TIME_W-1:0]             time_now;
  logic        [     NUM_IRQ-1:0]             sched_irq;
  logic                                       sched_quiet;
  logic        [     NUM_CTX-1:0]             post_mask;
  bp_cfg_t                                    bp_cfg;
  ev_post_t    [  2*NUM_CHAN-1:0]             dfe_ev;
  logic                                       rearm_valid;
  logic        [   NUM_GROUP-1:0]             rearm_groups;
  logic                                       dfe_overflow;

  // DMA
  logic        [      BANK_W-1:0]             dma_wr_bank;
  abort_req_t                                 dma_abort;
  logic                                       dma_idle;

  // Capture
  cap_wr_t     [   NUM_SPORT-1:0]             cap_wr;
  logic        [   NUM_SPORT-1:0][CHAN_W-1:0] cap_chan;
  cap_own_t    [    NUM_CHAN-1:0]             cap_own;

  // Read by testbenches through a hierarchical reference
  retire_t                                    retire_trace;
  cpl_trace_t                                 cpl_trace;
  abort_trace_t                               abort_trace;
  capture_trace_t                             capture_trace;

  // ===========================================================================
  // Controller
  // ===========================================================================

  ak_ctl #(
      .UNITS_BUILT(UNITS_BUILT)
  ) u_ctl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_to_sched  (ctl_to_sched),
      .i_from_sched(sched_to_ctl),
      .o_abort_req (ctl_abort),
      .o_fault_rec (fault_rec),
      .i_kill      (kill),
      .o_kill_ack  (ctl_kill_ack),
      .i_cpl_valid (cpl_valid),
      .i_cpl       (cpl),
      .o_job_valid (job_valid),
      .o_job       (job),
      .i_job_ready (job_ready),
      .i_unit_idle (unit_idle),
      .o_own_op    (own_op),
      .i_bank_stat (bank_stat),
      .o_scalar_req(ctl_scalar_req),
      .i_scalar_rsp(ctl_scalar_rsp),
      .o_reg_req   (ctl_reg_req),
      .i_reg_rsp   (ctl_reg_rsp),
      .i_dbg_req   (tcm_req),
      .o_dbg_rsp   (tcm_rsp),
      .i_bp_cfg    (bp_cfg),
      .o_retire    (retire_trace)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  ak_sched u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctl        (ctl_to_sched),
      .o_sched      (sched_to_ctl),
      .i_abort_ctl  (ctl_abort),
      .i_fault      (fault_rec),
      .i_abort_dma  (dma_abort),
      .i_dfe_ev     (dfe_ev),
      .i_mem_ev     (mem_ev),
      .i_cpl_valid  (unit_cpl_valid),
      .i_cpl        (unit_cpl),
      .o_cpl_ready  (unit_cpl_ready),
      .o_cpl_valid  (cpl_valid),
      .o_cpl        (cpl),
      .o_kill       (kill),
      .i_kill_ack   (kill_ack),
      .o_rearm_valid(rearm_valid),
      .o_rearm_groups(rearm_groups),
      .i_reg_req    (sched_reg_req),
      .o_reg_rsp    (sched_reg_rsp),
      .i_post_mask  (post_mask),
      .o_irq_set    (sched_irq),
      .o_time       (time_now),
      .o_quiet      (sched_quiet),
      .o_abort_trace(abort_trace)
  );

  assign cpl_trace = '{valid: cpl_valid, rec: cpl};

  // ===========================================================================
  // Configuration and APB
  // ===========================================================================

  logic dma_stop;

  ak_cfg u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_psel    (i_apb_psel),
      .i_apb_penable (i_apb_penable),
      .i_apb_pwrite  (i_apb_pwrite),
      .i_apb_paddr   (i_apb_paddr),
      .i_apb_pwdata  (i_apb_pwdata),
      .i_apb_pstrb   (i_apb_pstrb),
      .i_apb_pprot   (i_apb_pprot),
      .o_apb_pready  (o_apb_pready),
      .o_apb_prdata  (o_apb_prdata),
      .o_apb_pslverr (o_apb_pslverr),
      .i_ctl_reg_req (ctl_reg_req),
      .o_ctl_reg_rsp (ctl_reg_rsp),
      .o_tcm_req     (tcm_req),
      .i_tcm_rsp     (tcm_rsp),
      .o_bank_req    (dbg_scalar_req),
      .i_bank_rsp    (dbg_scalar_rsp),
      .o_sched_req   (sched_reg_req),
      .i_sched_rsp   (sched_reg_rsp),
      .o_dfe_req     (dfe_reg_req),
      .i_dfe_rsp     (dfe_reg_rsp),
      .o_mem_req     (mem_reg_req),
      .i_mem_rsp     (mem_reg_rsp),
      .i_time        (time_now),
      .i_sched_irq   (sched_irq),
      .i_sched_quiet (sched_quiet),
      .i_dfe_overflow(dfe_overflow),
      .i_dma_idle    (dma_idle),
      .o_dma_stop    (dma_stop),
      .o_post_mask   (post_mask),
      .o_bp          (bp_cfg),
      .o_irq         (o_irq)
  );

  // ===========================================================================
  // Data memory and crossbar
  // ===========================================================================

  // The controller's acknowledge joins that of ak_mem, so the restart also
  // waits for a bank or register access of the groups still in MEM
  assign kill_ack[KILL_ACK_MEM] = mem_kill_ack && ctl_kill_ack;

  logic [NUM_CHAN-1:0] chan_home;

  ak_mem u_mem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_strm_req      (strm_req),
      .o_strm_rsp      (strm_rsp),
      .i_strm_ctl      (strm_ctl),
      .i_dma_wr_bank   (dma_wr_bank),
      .i_job_valid     (job_valid),
      .i_job_ready     (job_ready),
      .i_job           (job),
      .i_own_op        (own_op),
      .o_bank_stat     (bank_stat),
      .o_ev_post       (mem_ev),
      .i_kill          (kill),
      .o_kill_ack      (mem_kill_ack),
      .i_cap_wr        (cap_wr),
      .i_cap_chan      (cap_chan),
      .i_cap_own       (cap_own),
      .o_chan_home     (chan_home),
      .i_ctl_scalar_req(ctl_scalar_req),
      .o_ctl_scalar_rsp(ctl_scalar_rsp),
      .i_dbg_scalar_req(dbg_scalar_req),
      .o_dbg_scalar_rsp(dbg_scalar_rsp),
      .i_reg_req       (mem_reg_req),
      .o_reg_rsp       (mem_reg_rsp)
  );

  // ===========================================================================
  // MAC cluster 0
  // ===========================================================================

  ak_cmac #(
      .UNIT(UNIT_CMAC0)
  ) u_cmac0 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid[UNIT_CMAC0]),
      .i_job      (job),
      .o_job_ready(job_ready[UNIT_CMAC0]),
      .o_idle     (unit_idle[UNIT_CMAC0]),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req[PORT_CMAC0_D:PORT_CMAC0_A]),
      .i_strm_rsp (strm_rsp[PORT_CMAC0_D:PORT_CMAC0_A]),
      .o_strm_ctl (strm_ctl[PORT_CMAC0_D:PORT_CMAC0_A]),
      .o_cpl_valid(unit_cpl_valid[UNIT_CMAC0]),
      .o_cpl      (unit_cpl[UNIT_CMAC0]),
      .i_cpl_ready(unit_cpl_ready[UNIT_CMAC0]),
      .i_kill     (kill),
      .o_kill_ack (kill_ack[UNIT_CMAC0])
  );

  // ===========================================================================
  // MAC cluster 1
  // ===========================================================================

  ak_cmac #(
      .UNIT(UNIT_CMAC1)
  ) u_cmac1 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid[UNIT_CMAC1]),
      .i_job      (job),
      .o_job_ready(job_ready[UNIT_CMAC1]),
      .o_idle     (unit_idle[UNIT_CMAC1]),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req[PORT_CMAC1_D:PORT_CMAC1_A]),
      .i_strm_rsp (strm_rsp[PORT_CMAC1_D:PORT_CMAC1_A]),
      .o_strm_ctl (strm_ctl[PORT_CMAC1_D:PORT_CMAC1_A]),
      .o_cpl_valid(unit_cpl_valid[UNIT_CMAC1]),
      .o_cpl      (unit_cpl[UNIT_CMAC1]),
      .i_cpl_ready(unit_cpl_ready[UNIT_CMAC1]),
      .i_kill     (kill),
      .o_kill_ack (kill_ack[UNIT_CMAC1])
  );

  // ===========================================================================
  // Complex ALU cluster
  // ===========================================================================

  ak_calu u_calu (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid[UNIT_CALU]),
      .i_job      (job),
      .o_job_ready(job_ready[UNIT_CALU]),
      .o_idle     (unit_idle[UNIT_CALU]),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req[PORT_CALU_D:PORT_CALU_A]),
      .i_strm_rsp (strm_rsp[PORT_CALU_D:PORT_CALU_A]),
      .o_strm_ctl (strm_ctl[PORT_CALU_D:PORT_CALU_A]),
      .o_cpl_valid(unit_cpl_valid[UNIT_CALU]),
      .o_cpl      (unit_cpl[UNIT_CALU]),
      .i_cpl_ready(unit_cpl_ready[UNIT_CALU]),
      .i_kill     (kill),
      .o_kill_ack (kill_ack[UNIT_CALU])
  );

  // ===========================================================================
  // Viterbi decoder
  // ===========================================================================

  ak_vit u_vit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid[UNIT_VIT]),
      .i_job      (job),
      .o_job_ready(job_ready[UNIT_VIT]),
      .o_idle     (unit_idle[UNIT_VIT]),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req[PORT_VIT_OUT:PORT_VIT_IN]),
      .i_strm_rsp (strm_rsp[PORT_VIT_OUT:PORT_VIT_IN]),
      .o_strm_ctl (strm_ctl[PORT_VIT_OUT:PORT_VIT_IN]),
      .o_cpl_valid(unit_cpl_valid[UNIT_VIT]),
      .o_cpl      (unit_cpl[UNIT_VIT]),
      .i_cpl_ready(unit_cpl_ready[UNIT_VIT]),
      .i_kill     (kill),
      .o_kill_ack (kill_ack[UNIT_VIT])
  );

  // ===========================================================================
  // Bit accelerator
  // ===========================================================================

  ak_bit u_bit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid[UNIT_BIT]),
      .i_job      (job),
      .o_job_ready(job_ready[UNIT_BIT]),
      .o_idle     (unit_idle[UNIT_BIT]),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req[PORT_BIT_TAB:PORT_BIT_IN]),
      .i_strm_rsp (strm_rsp[PORT_BIT_TAB:PORT_BIT_IN]),
      .o_strm_ctl (strm_ctl[PORT_BIT_TAB:PORT_BIT_IN]),
      .o_cpl_valid(unit_cpl_valid[UNIT_BIT]),
      .o_cpl      (unit_cpl[UNIT_BIT]),
      .i_cpl_ready(unit_cpl_ready[UNIT_BIT]),
      .i_kill     (kill),
      .o_kill_ack (kill_ack[UNIT_BIT])
  );

  // ===========================================================================
  // DMA
  // ===========================================================================

  ak_dma u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid[UNIT_DMA]),
      .i_job        (job),
      .o_job_ready  (job_ready[UNIT_DMA]),
      .o_idle       (unit_idle[UNIT_DMA]),
      .i_bank_stat  (bank_stat),
      .o_strm_req   (strm_req[PORT_DMA_FROM:PORT_DMA_TO]),
      .i_strm_rsp   (strm_rsp[PORT_DMA_FROM:PORT_DMA_TO]),
      .o_strm_ctl   (strm_ctl[PORT_DMA_FROM:PORT_DMA_TO]),
      .o_wr_bank    (dma_wr_bank),
      .o_cpl_valid  (unit_cpl_valid[UNIT_DMA]),
      .o_cpl        (unit_cpl[UNIT_DMA]),
      .i_cpl_ready  (unit_cpl_ready[UNIT_DMA]),
      .i_kill       (kill),
      .o_kill_ack   (kill_ack[UNIT_DMA]),
      .o_abort      (dma_abort),
      .i_stop       (dma_stop),
      .o_axi_idle   (dma_idle),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast)
  );

  // The traces are read by testbenches only
  logic unused_trace;
  assign unused_trace = ^{retire_trace, cpl_trace, abort_trace};

  // ===========================================================================
  // Front end
  // ===========================================================================

  ak_dfe u_dfe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sample_valid(i_sample_valid),
      .i_sample_i    (i_sample_i),
      .i_sample_q    (i_sample_q),
      .o_gain_word   (o_gain_word),
      .o_gain_strobe (o_gain_strobe),
      .o_cap_wr      (cap_wr),
      .o_cap_chan    (cap_chan),
      .o_cap_own     (cap_own),
      .i_bank_stat   (bank_stat),
      .i_chan_home   (chan_home),
      .o_ev_post     (dfe_ev),
      .i_kill        (kill),
      .i_rearm_valid (rearm_valid),
      .i_rearm_groups(rearm_groups),
      .i_reg_req     (dfe_reg_req),
      .o_reg_rsp     (dfe_reg_rsp),
      .o_overflow    (dfe_overflow),
      .o_cap_trace   (capture_trace)
  );

  // Read by testbenches only
  logic unused_capture_trace;
  assign unused_capture_trace = ^capture_trace;
endmodule
