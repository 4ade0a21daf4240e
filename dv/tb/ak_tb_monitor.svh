// =============================================================================
// ak_tb_monitor.svh : trace and gain word monitors
// =============================================================================

// In one cycle the scoreboard gets the completion, the retire record, the
// first cycle of an abort and the restart of an abort, in that order.
class ak_retire_monitor;

  virtual ak_trace_if vif;
  ak_tb_scoreboard    sb;
  int                 log_fd;
  int unsigned        retired[NUM_CTX];
  bit [XLEN-1:0]      last_pc[NUM_CTX];
  longint             done_at[NUM_CTX];
  int unsigned        completions;
  longint             since_reset;

  function new(virtual ak_trace_if vif, ak_tb_scoreboard sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void open_log(string path);
    log_fd = $fopen(path, "w");
  endfunction

  function int unsigned total();
    int unsigned sum = 0;
    foreach (retired[c]) sum += retired[c];
    return sum;
  endfunction

  function bit issue_goes_first(retire_t rec, cpl_trace_t cpl);
    return rec.valid === 1'b1 && cpl.valid === 1'b1 && !$isunknown(rec) &&
           rec.insn[6:0] == OPC_ISSUE && rec.ctx == cpl.rec.ctx &&
           rec.insn[14:12] == cpl.rec.unit && sb.inv.outstanding(int'(rec.ctx), int'(rec.insn[14:12])) == 0;
  endfunction

  function void pass_completion(cpl_trace_t cpl);
    if ($isunknown(cpl.valid) || (cpl.valid === 1'b1 && $isunknown(cpl))) begin
      ak_tb_log::error("completion: completion trace has unknown bits");
    end
    if (cpl.valid === 1'b1) begin
      completions++;
      if (log_fd != 0) begin
        $fdisplay(log_fd, "%0d cpl unit=%0d ctx=%0d slot=%0d status=%0d result=%08h %08h",
                  since_reset, cpl.rec.unit, cpl.rec.ctx, cpl.rec.slot, cpl.rec.status,
                  cpl.rec.result[0], cpl.rec.result[1]);
      end
      sb.completion(cpl.rec);
    end
  endfunction

  function void pass_abort(abort_trace_t abt);
    if ($isunknown({abt.first_valid, abt.restart_valid})) begin
      ak_tb_log::error("abort: abort trace valid bits are unknown");
    end
    if (abt.first_valid === 1'b1) begin
      int causes[NUM_GROUP];
      for (int g = 0; g < NUM_GROUP; g++) begin
        causes[g] = int'(abt.cause[g]);
        if (abt.first_groups[g] !== 1'b1) continue;
        if (log_fd != 0) begin
          $fdisplay(log_fd, "%0d abort group=%0d cause=%0d", since_reset, g, abt.cause[g]);
        end
      end
      sb.abort_first_set(abt.first_groups, causes);
    end
  endfunction

  function void pass_retire(retire_t rec);
    if ($isunknown(rec.valid)) begin
      ak_tb_log::error("retire: valid bit of the retire trace is unknown");
    end else if (rec.valid === 1'b1) begin
      if ($isunknown(rec)) begin
        ak_tb_log::error($sformatf(
            "retire: ctx %0d pc 0x%05h has unknown bits (a read of unwritten memory or an unknown in the design)",
            rec.ctx, rec.pc));
      end
      retired[rec.ctx]++;
      last_pc[rec.ctx] = rec.pc;
      // done (task opcode, funct7 4); the record shows the cycle after it
      if (rec.insn == 32'h0800_000B) done_at[rec.ctx] = since_reset - 1;
      if (log_fd != 0) begin
        $fdisplay(log_fd, "%0d ctx=%0d pc=%05h insn=%08h rd=%0d%s%08h mem=%0d %05h %b %08h",
                  since_reset, rec.ctx, rec.pc, rec.insn, rec.rd, rec.rd_we ? "=" : "~",
                  rec.rd_value, rec.mem_we, rec.mem_addr, rec.mem_strobe, rec.mem_wdata);
      end
      sb.retire(rec);
    end
  endfunction

  task run();
    retire_t      rec;
    cpl_trace_t   cpl;
    abort_trace_t abt;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        since_reset = 0;
        sb.edge_done();
        continue;
      end
      sb.tick();
      since_reset++;

      cpl = vif.cb.cpl;
      abt = vif.cb.abt;
      rec = vif.cb.rec;

      // A job that completes at once (an undefined op code) can be written
      // to its slot in the cycle in which its issue shows in the retire
      // trace, so that issue goes first. A record shows the cycle after its
      // instruction retired, so it also goes ahead of an abort that starts
      // in the cycle of the record.
      if (issue_goes_first(rec, cpl)) begin
        pass_retire(rec);
        pass_completion(cpl);
      end else begin
        pass_completion(cpl);
        pass_retire(rec);
      end
      pass_abort(abt);

      if (abt.restart_valid === 1'b1) begin
        for (int g = 0; g < NUM_GROUP; g++) begin
          if (abt.restart_groups[g] !== 1'b1) continue;
          if (log_fd != 0) $fdisplay(log_fd, "%0d restart group=%0d", since_reset, g);
          sb.abort_restart(g);
        end
      end
      sb.edge_done();
    end
  endtask

endclass

class ak_gain_monitor;

  virtual ak_sample_if              vif;
  int unsigned                      strobes;
  bit [NUM_GAIN-1:0][GAIN_W-1:0]    last_word;

  function new(virtual ak_sample_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) continue;
      if (vif.cb.gain_strobe) begin
        strobes++;
        last_word = vif.cb.gain_word;
        ak_tb_log::info($sformatf("gain: words %p", vif.cb.gain_word));
      end
    end
  endtask

endclass
