// =============================================================================
// ak_ctl_issue.sv : job and ownership checks, messages and fast start
// =============================================================================

module ak_ctl_issue
  import ak_pkg::*;
  import ak_ctl_pkg::*;
(
    // Instruction in ID
    input dec_t             i_id_dec,
    input logic [CTX_W-1:0] i_id_ctx,

    // Instructions in EX and MEM
    input ex_t             i_ex,
    input logic [XLEN-1:0] i_ex_rs1,
    input logic [XLEN-1:0] i_ex_rs2,
    input mem_t            i_mem,
    input logic            i_job_send,
    input logic            i_own_send,

    // Context state
    input sdesc_t [NUM_CTX-1:0][ NUM_DESC-1:0]           i_desc,
    input logic   [NUM_CTX-1:0][NUM_PARAM-1:0][XLEN-1:0] i_param,
    input logic   [NUM_CTX-1:0][  GROUP_W-1:0]           i_group,
    input logic   [NUM_CTX-1:0][  EPOCH_W-1:0]           i_epoch,
    input logic   [NUM_CTX-1:0]                          i_armed,
    input logic   [NUM_CTX-1:0][   TIME_W-1:0]           i_deadline,

    // Bank and unit status
    input bank_stat_t [NUM_BANK-1:0] i_bank_stat,
    input logic       [NUM_UNIT-1:0] i_job_ready,
    input logic       [NUM_UNIT-1:0] i_unit_idle,

    // Fast start of the issue in ID
    output logic o_id_fast,

    // Checks of the instruction in EX
    output logic [NUM_DESC-1:0][BANK_W-1:0] o_ex_banks,
    output logic [NUM_DESC-1:0]             o_ex_bank_valid,
    output logic [  BANK_W-1:0]             o_own_bank,
    output logic                            o_job_twice,
    output logic [  BANK_W-1:0]             o_job_twice_bank,
    output logic                            o_job_owner_bad,
    output logic [  BANK_W-1:0]             o_job_owner_bank,
    output logic                            o_job_busy,
    output logic                            o_own_bad,
    output logic                            o_own_busy,

    // Messages
    output logic    [NUM_UNIT-1:0] o_job_valid,
    output job_t                   o_job,
    output own_op_t                o_own_op
);

  // ===========================================================================
  // Fast start flags
  // ===========================================================================

  // The bank status and unit idle flags are registered, so they miss an issue
  // or ownership operation that is in EX or MEM now. Fast start is refused
  // when one of those names the same unit or one of the same banks, and when
  // a setdesc of this context in EX may change the bank numbers read here.
  logic   [  UNIT_W-1:0]             id_unit;
  logic   [NUM_DESC-1:0]             id_bank_valid;
  logic   [NUM_DESC-1:0][BANK_W-1:0] id_banks;
  logic                              fast_block;
  logic                              fast_ready;
  owner_t                            id_owner;

  logic   [         7:0]             job_ready_ext;
  logic   [         7:0]             unit_idle_ext;

  assign job_ready_ext = 8'(i_job_ready);
  assign unit_idle_ext = 8'(i_unit_idle);
  assign id_unit       = i_id_dec.funct3;
  assign id_bank_valid = i_id_dec.rs1[NUM_DESC-1:0];
  assign id_owner      = '{kind: OWN_GROUP, id: i_group[i_id_ctx]};

  always_comb begin
    for (int i = 0; i < NUM_DESC; i++) begin
      id_banks[i]        = i_desc[i_id_ctx][i].bank;
      o_ex_banks[i]      = i_desc[i_ex.ctx][i].bank;
      o_ex_bank_valid[i] = i_ex.dec.rs1[i];
    end
  end

  function automatic logic banks_meet(
      logic [NUM_DESC-1:0] valid_a, logic [NUM_DESC-1:0][BANK_W-1:0] banks_a,
      logic [NUM_DESC-1:0] valid_b, logic [NUM_DESC-1:0][BANK_W-1:0] banks_b);
    logic meet;
    meet = 1'b0;
    for (int i = 0; i < NUM_DESC; i++) begin
      for (int j = 0; j < NUM_DESC; j++) begin
        if (valid_a[i] && valid_b[j] && banks_a[i] == banks_b[j]) meet = 1'b1;
      end
    end
    return meet;
  endfunction

  always_comb begin
    fast_ready = unit_idle_ext[id_unit];
    for (int i = 0; i < NUM_DESC; i++) begin
      if (id_bank_valid[i]) begin
        if (i_bank_stat[id_banks[i]].ticket_next != i_bank_stat[id_banks[i]].ticket_serve ||
            i_bank_stat[id_banks[i]].owner_final != id_owner) begin
          fast_ready = 1'b0;
        end
      end
    end

    fast_block = 1'b0;
    if (i_ex.valid && !i_ex.pseudo) begin
      if (i_ex.dec.kind == K_ISSUE && (i_ex.dec.funct3 == id_unit || banks_meet(
              o_ex_bank_valid, o_ex_banks, id_bank_valid, id_banks
          ))) begin
        fast_block = 1'b1;
      end
      if (i_ex.dec.kind == K_OWN && banks_meet(
              4'b0001, {NUM_DESC{i_ex_rs1[BANK_W-1:0]}}, id_bank_valid, id_banks
          )) begin
        fast_block = 1'b1;
      end
      if (i_ex.dec.kind == K_SETDESC && i_ex.ctx == i_id_ctx) fast_block = 1'b1;
    end
    if (i_mem.valid && i_mem.is_issue && (i_mem.unit == id_unit || banks_meet(
            i_mem.bank_valid, i_mem.banks, id_bank_valid, id_banks
        ))) begin
      fast_block = 1'b1;
    end
  end

  assign o_id_fast = i_id_dec.kind == K_ISSUE && fast_ready && !fast_block;

  // ===========================================================================
  // EX stage: job and ownership checks
  // ===========================================================================

  owner_t ex_owner;

  assign ex_owner   = '{kind: OWN_GROUP, id: i_group[i_ex.ctx]};
  assign o_own_bank = i_ex_rs1[BANK_W-1:0];

  always_comb begin
    o_job_twice      = 1'b0;
    o_job_twice_bank = '0;
    o_job_owner_bad  = 1'b0;
    o_job_owner_bank = '0;
    o_job_busy       = !job_ready_ext[i_ex.dec.funct3];
    for (int j = NUM_DESC - 1; j >= 0; j--) begin
      for (int i = 0; i < j; i++) begin
        if (o_ex_bank_valid[i] && o_ex_bank_valid[j] && o_ex_banks[i] == o_ex_banks[j]) begin
          o_job_twice      = 1'b1;
          o_job_twice_bank = o_ex_banks[j];
        end
      end
    end
    for (int i = NUM_DESC - 1; i >= 0; i--) begin
      if (o_ex_bank_valid[i]) begin
        if (i_bank_stat[o_ex_banks[i]].owner_final != ex_owner) begin
          o_job_owner_bad  = 1'b1;
          o_job_owner_bank = o_ex_banks[i];
        end
        if (i_bank_stat[o_ex_banks[i]].ticket_full) o_job_busy = 1'b1;
      end
    end

    if (i_ex.dec.funct7[1:0] == 2'd0) begin
      o_own_bad = i_bank_stat[o_own_bank].owner_final.kind != OWN_FREE;
    end else begin
      o_own_bad = i_bank_stat[o_own_bank].owner_final != ex_owner;
    end
    o_own_busy = i_bank_stat[o_own_bank].ticket_full;
  end

  // ===========================================================================
  // Job and ownership messages
  // ===========================================================================

  always_comb begin
    o_job_valid      = NUM_UNIT'(i_job_send ? (8'd1 << i_ex.dec.funct3) : 8'd0);

    o_job            = '0;
    o_job.unit       = unit_e'(i_ex.dec.funct3);
    o_job.op         = i_ex.dec.funct7;
    o_job.ctx        = i_ex.ctx;
    o_job.group      = i_group[i_ex.ctx];
    o_job.epoch      = i_epoch[i_ex.ctx];
    o_job.slot       = i_ex.dec.rd[SLOT_W-1:0];
    o_job.armed      = i_armed[i_ex.ctx];
    o_job.deadline   = i_deadline[i_ex.ctx];
    o_job.fast       = i_ex.fast;
    o_job.desc_valid = o_ex_bank_valid;
    o_job.desc       = i_desc[i_ex.ctx];
    o_job.param      = i_param[i_ex.ctx];
    for (int i = 0; i < NUM_DESC; i++) begin
      o_job.ticket[i] = i_bank_stat[o_ex_banks[i]].ticket_next;
    end

    o_own_op        = '0;
    o_own_op.valid  = i_own_send;
    o_own_op.op     = bank_op_e'(i_ex.dec.funct7[1:0]);
    o_own_op.bank   = o_own_bank;
    o_own_op.ctx    = i_ex.ctx;
    o_own_op.group  = i_group[i_ex.ctx];
    o_own_op.epoch  = i_epoch[i_ex.ctx];
    o_own_op.target = i_ex_rs2[GROUP_W-1:0];
  end

  // The stage records are passed whole, and only some fields are needed here
  logic unused_stage_fields;

  assign unused_stage_fields = ^{i_id_dec, i_ex, i_ex_rs1, i_ex_rs2, i_mem};

endmodule
