// =============================================================================
// ak_tb_invariant.svh : bank ownership invariant monitor
// =============================================================================

// Checks that only a bank's owner uses it. Each retired scalar bank access
// and each completed job is held against the model's owner of its banks,
// taken before the model is stepped with the record. The model's registers
// give load addresses and descriptor words, and CTX_GROUP writes seen on APB
// give each context's group.
class ak_tb_invariant;

  ak_tb_model  model;

  bit [GROUP_W-1:0] group_of[NUM_CTX];
  bit [31:0]        desc_word0[NUM_CTX][NUM_DESC];
  bit [31:0]        desc_word1[NUM_CTX][NUM_DESC];

  // Banks of the outstanding jobs of each context and unit, oldest first
  bit [NUM_BANK-1:0] jobs[NUM_CTX][NUM_UNIT][$];

  // Owners when an abort of the group began. Instructions in MEM and WB at
  // the first kill cycle still retire (interface section 8), with the
  // accesses they made under the group's ownership before the abort.
  bit               aborting[NUM_GROUP];
  int               owner_at_abort[NUM_GROUP][NUM_BANK];

  int unsigned      scalar_checked;
  int unsigned      jobs_checked;
  int unsigned      violations;

  function new(ak_tb_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      group_of[ctx] = '0;
      for (int n = 0; n < NUM_DESC; n++) begin
        desc_word0[ctx][n] = '0;
        desc_word1[ctx][n] = '0;
      end
      for (int unit = 0; unit < NUM_UNIT; unit++) jobs[ctx][unit].delete();
    end
    for (int group = 0; group < NUM_GROUP; group++) aborting[group] = 0;
  endfunction

  // ===========================================================================
  // Observations
  // ===========================================================================

  function void apb_write(bit [ADDR_W-1:0] addr, bit [31:0] data);
    bit [ADDR_W-1:0] offset = addr - ak_tb_regs::CTX_BASE;
    if (addr < ak_tb_regs::CTX_BASE || offset >= ADDR_W'(NUM_CTX * ak_tb_regs::CTX_STRIDE)) return;
    if (offset[5:0] == 6'(ak_tb_regs::CTX_GROUP)) group_of[offset[8:6]] = data[GROUP_W-1:0];
  endfunction

  // Called before the model starts the abort, so its owners are still the
  // ones from before the kill
  function void abort_first(int group);
    if (model.active && group < NUM_GROUP) begin
      aborting[group] = 1;
      for (int bank = 0; bank < NUM_BANK; bank++) owner_at_abort[group][bank] = model.bank_owner(bank);
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (int'(group_of[ctx]) != group) continue;
      for (int unit = 0; unit < NUM_UNIT; unit++) jobs[ctx][unit].delete();
    end
  endfunction

  function void abort_restart(int group);
    if (group < NUM_GROUP) aborting[group] = 0;
  endfunction

  // Called with each retire record before the model steps it
  function void retire(retire_t rec);
    bit [31:0] insn = rec.insn;
    int        ctx  = int'(rec.ctx);
    bit [31:0] addr;
    bit        access = 0;

    if (!model.active) return;

    // Scalar accesses
    if (insn[1:0] == 2'b11) begin
      case (insn[6:0])
        7'h03: begin
          addr   = rs_value(ctx, insn[19:15]) + {{20{insn[31]}}, insn[31:20]};
          access = 1;
        end
        7'h23: begin
          addr   = 32'(rec.mem_addr);
          access = 1;
        end
        7'h2B: begin
          if (insn[14:12] == 3'd0) begin
            desc_word0[ctx][insn[26:25]] = rs_value(ctx, insn[19:15]);
            desc_word1[ctx][insn[26:25]] = rs_value(ctx, insn[24:20]);
          end
        end
        7'h7B: issued(ctx, int'(insn[14:12]), insn[18:15]);
        default: ;
      endcase
    end else if (insn[15:13] == 3'b010 && insn[1:0] == 2'b00) begin
      addr   = rs_value(ctx, 5'(8 + insn[9:7])) + {25'h0, insn[5], insn[12:10], insn[6], 2'b00};
      access = 1;
    end else if (insn[15:13] == 3'b010 && insn[1:0] == 2'b10) begin
      addr   = rs_value(ctx, 5'd2) + {24'h0, insn[3:2], insn[12], insn[6:4], 2'b00};
      access = 1;
    end else if (insn[15:13] == 3'b110 && insn[1:0] != 2'b01) begin
      addr   = 32'(rec.mem_addr);
      access = 1;
    end

    if (access && addr[31:16] == 16'h0008) begin
      scalar_checked++;
      expect_owner(int'(addr[15:12]), ctx, $sformatf("scalar access 0x%05h by ctx %0d at pc 0x%05h",
                                                      addr[19:0], ctx, rec.pc));
    end
  endfunction

  function void completion(cpl_t cpl);
    bit [NUM_BANK-1:0] banks;
    int ctx  = int'(cpl.ctx);
    int unit = int'(cpl.unit);
    if (!model.active) return;
    if (jobs[ctx][unit].size() == 0) begin
      ak_tb_log::error($sformatf("invariant: completion of unit %0d for ctx %0d with no job issued",
                                 unit, ctx));
      return;
    end
    banks = jobs[ctx][unit].pop_front();
    jobs_checked++;
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      if (banks[bank]) begin
        expect_owner(bank, ctx, $sformatf("job of unit %0d, ctx %0d, slot %0d", unit, ctx, cpl.slot));
      end
    end
  endfunction

  function int outstanding(int ctx, int unit);
    return jobs[ctx][unit].size();
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function bit [31:0] rs_value(int ctx, bit [4:0] rs);
    return rs == 0 ? 32'h0 : model.reg_value(ctx, int'(rs));
  endfunction

  function void issued(int ctx, int unit, bit [3:0] mask);
    bit [NUM_BANK-1:0] banks = '0;
    if (unit >= NUM_UNIT) return;
    for (int n = 0; n < NUM_DESC; n++) begin
      if (mask[n]) banks[desc_word1[ctx][n][23:20]] = 1'b1;
    end
    jobs[ctx][unit].push_back(banks);
  endfunction

  function void expect_owner(int bank, int ctx, string what);
    int owner = aborting[group_of[ctx]] ? owner_at_abort[group_of[ctx]][bank] : model.bank_owner(bank);
    bit [6:0] expected = {2'(OWN_GROUP), group_of[ctx]};
    if (owner == int'(expected)) begin
      ak_tb_log::checks++;
      return;
    end
    violations++;
    ak_tb_log::error($sformatf("invariant: %s uses bank %0d owned by kind %0d id %0d, not group %0d",
                               what, bank, owner[6:5], owner[4:0], group_of[ctx]));
  endfunction

endclass
