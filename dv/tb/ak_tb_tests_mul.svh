// =============================================================================
// ak_tb_tests_mul.svh : multiply hazard tests
// =============================================================================

localparam bit [ADDR_W-1:0] MUL_COUNT     = 20'h1_1F40;
localparam bit [ADDR_W-1:0] MUL_SIGNATURE = 20'h1_1F44;
localparam bit [ADDR_W-1:0] MUL_PEER      = 20'h1_1F48;
localparam bit [ADDR_W-1:0] MUL_PEER_SIG  = 20'h1_1F4C;
localparam bit [ADDR_W-1:0] MUL_SELECT    = 20'h1_1F50;

// addi zero, zero, 0x7A: the instruction right before a multiply in
// dv/tests/cases/fw/mul_abort.S
localparam bit [31:0]       MUL_MARKER    = 32'h07A0_0013;

// ===========================================================================
// Common steps
// ===========================================================================

class ak_test_mul_base extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function bit is_multiply(bit [31:0] insn);
    return insn[6:0] == 7'h33 && insn[31:25] == 7'h01 && !insn[14];
  endfunction

  task load_program(string name, output bit ok);
    env.sb.set_live(RGN_DTCM, 1);
    env.reset(4);
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, {name, ".itcm.hex"}),
                       env.cfg.path(env.cfg.fw_dir, {name, ".dtcm.hex"}), ok);
    if (!ok) return;
    for (int n = 0; n < 4; n++) env.apb.poke(MUL_COUNT + ADDR_W'(4 * n), 32'h0);
    env.apb.poke(MBOX_STATE, ST_BOOT);
  endtask

  // A mailbox word against the model's DTCM
  task expect_model_word(bit [ADDR_W-1:0] addr, string what);
    bit [31:0] data;
    env.apb.peek(addr, data);
    if (!env.sb.need_model(what)) return;
    ak_tb_log::check(data == env.model.read_word(addr), $sformatf(
                     "%s: 0x%05h is 0x%08h, model 0x%08h", what, addr, data, env.model.read_word(addr)));
  endtask

  task expect_all_compared(string what);
    if (!env.sb.need_model("commit-by-commit comparison")) return;
    ak_tb_log::check(env.sb.retire_checked == env.retire_mon.total(), $sformatf(
                     "%s: %0d of %0d commits compared", what, env.sb.retire_checked, env.retire_mon.total()));
  endtask

endclass

// ===========================================================================
// Uses and producers at every distance
// ===========================================================================

// One context runs +program (mul_use or mul_feed), whose cases each put a
// multiply and another instruction at a distance of 0 to 4, for the
// multiplies selected by +ops (bit 0 mul, 1 mulh, 2 mulhsu, 3 mulhu). Every
// record is compared with the model, and the firmware's case count and
// signature are checked at the end.
class ak_test_mul_distance extends ak_test_mul_base;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    string     image = "mul_use";
    int        cases = 320;
    int        ops = 15;
    bit        ok;
    bit [31:0] data;

    void'($value$plusargs("program=%s", image));
    void'($value$plusargs("cases=%d", cases));
    void'($value$plusargs("ops=%d", ops));
    load_program(image, ok);
    if (!ok) return;
    env.apb.poke(MUL_SELECT, 32'(ops));
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    wait_state(ST_DONE, 2000, ok);
    if (!ok) return;

    read_expect(MUL_COUNT, 32'(cases), {image, ": cases run"});
    expect_model_word(MUL_SIGNATURE, {image, ": signature"});
    env.apb.peek(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_FAULT_CAUSE), data);
    ak_tb_log::check(data == 0, $sformatf("%s: fault cause %0d recorded", image, data));
    expect_all_compared(image);
  endtask

endclass

// ===========================================================================
// Context switches and hardware loops
// ===========================================================================

// dv/tests/cases/fw/mul_switch.S: context 0 multiplies and yields to context
// 1, which ranks first and whose first instruction reads the same register
// number, then reads the product after its resume. Context 1 ends each turn
// with a multiply read by its wait. The second half puts multiplies, and
// yields behind multiplies, at the ends of both loop levels.
class ak_test_mul_switch extends ak_test_mul_base;

  localparam int YIELDS = 60;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit        ok;
    bit [31:0] yields;
    bit [31:0] turns;

    load_program("mul_switch", ok);
    if (!ok) return;
    env.apb.poke(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_SCHED), 32'h70);
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 2);
    env.wait_cycles(100);
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    wait_state(ST_DONE, 400, ok);
    if (!ok) return;
    env.wait_cycles(100);

    // Every yield must have handed the controller to context 1
    env.apb.peek(MUL_COUNT, yields);
    env.apb.peek(MUL_PEER, turns);
    ak_tb_log::check(yields == YIELDS, $sformatf("mul_switch: %0d yields, expected %0d", yields, YIELDS));
    ak_tb_log::check(turns == yields, $sformatf("mul_switch: context 1 ran %0d turns for %0d yields",
                                                turns, yields));
    expect_model_word(MUL_SIGNATURE, "mul_switch: context 0 signature");
    expect_model_word(MUL_PEER_SIG, "mul_switch: context 1 signature");
    expect_all_compared("mul_switch");
  endtask

endclass

// ===========================================================================
// Aborts
// ===========================================================================

// dv/tests/cases/fw/mul_abort.S: context 0 (group 1) runs a stream of
// multiplies and their uses, and context 1 (group 2) another, passing a
// token with post and wait. Group 1 is aborted by GRP_CMD at random times
// (+aborts) and its restarted context woken by POST each time, until its
// whole run completes. Records of context 0 two cycles after the first
// kill cycle belong to the instruction that was in MEM then, so a multiply
// there was in MEM, and a marker there means that the multiply after it was
// in EX and is squashed. Both must have been met.
class ak_test_mul_abort extends ak_test_mul_base;

  localparam int ROUNDS = 20;

  int unsigned kills;
  int unsigned mul_in_mem;
  int unsigned mul_in_ex;
  int unsigned mul_in_wb;
  bit          watching;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // Classifies each abort of group 1 by the records of context 0 after its
  // first cycle, and fails on a record younger than the squash point
  task watch();
    retire_t      rec;
    abort_trace_t abt;
    longint       cycle = 0;
    longint       first = -1;
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n || !watching) continue;
      cycle++;
      rec = env.trc_vif.cb.rec;
      abt = env.trc_vif.cb.abt;
      if (first >= 0 && rec.valid === 1'b1 && rec.ctx == 3'd0) begin
        if (cycle == first + 1 && is_multiply(rec.insn)) mul_in_wb++;
        if (cycle == first + 2 && is_multiply(rec.insn)) mul_in_mem++;
        if (cycle == first + 2 && rec.insn == MUL_MARKER) mul_in_ex++;
        ak_tb_log::check(cycle <= first + 2, $sformatf(
                         "mul_abort: context 0 retired pc 0x%05h %0d cycles after the first kill cycle",
                         rec.pc, cycle - first));
      end
      if (abt.restart_valid === 1'b1 && abt.restart_groups[1] === 1'b1) first = -1;
      if (abt.first_valid === 1'b1 && abt.first_groups[1] === 1'b1) begin
        first = cycle;
        kills++;
      end
    end
  endtask

  virtual task body();
    int        aborts = 40;
    bit        ok;
    bit [31:0] aborts_before;
    bit [31:0] data;

    void'($value$plusargs("aborts=%d", aborts));
    load_program("mul_abort", ok);
    if (!ok) return;
    env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_WAKE), 32'(1 << EV_SW));
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 2);
    env.wait_cycles(20);
    watching = 1;
    fork
      watch();
    join_none
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);

    for (int n = 0; n < aborts; n++) begin
      env.wait_cycles(30 + $urandom_range(250));
      env.apb.peek(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), aborts_before);
      env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_CMD), 32'h4);
      env.apb.poll(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'hffff, aborts_before + 1, 100, ok);
      ak_tb_log::check(ok, $sformatf("mul_abort: abort %0d of group 1 not counted", n));
      env.apb.poke(ak_tb_regs::POST, 32'h1);
    end

    wait_state(ST_DONE, 2000, ok);
    watching = 0;
    if (!ok) return;
    env.wait_cycles(100);

    ak_tb_log::info($sformatf("mul_abort: %0d aborts of group 1, multiply in WB %0d, in MEM %0d, in EX %0d",
                              kills, mul_in_wb, mul_in_mem, mul_in_ex));
    ak_tb_log::check(kills == aborts, $sformatf("mul_abort: %0d abort sequences seen for %0d requests",
                                                kills, aborts));
    ak_tb_log::check(mul_in_mem > 0, "mul_abort: no abort met a multiply in MEM");
    ak_tb_log::check(mul_in_ex > 0, "mul_abort: no abort met a multiply in EX");
    read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'(aborts), "mul_abort: group 1 aborts");
    read_expect(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABORTS), 32'h0, "mul_abort: group 2 aborts");
    read_expect(MUL_COUNT, 32'(ROUNDS), "mul_abort: rounds of the restarted context");
    env.apb.peek(MUL_PEER, data);
    ak_tb_log::check(data > 0, "mul_abort: context 1 ran no turn");
    env.apb.peek(ak_tb_regs::ctx_reg(1, ak_tb_regs::CTX_FAULT_CAUSE), data);
    ak_tb_log::check(data == 0, $sformatf("mul_abort: context 1 fault cause %0d recorded", data));
    expect_model_word(MUL_SIGNATURE, "mul_abort: context 0 signature");
    expect_model_word(MUL_PEER, "mul_abort: context 1 turns");
    expect_model_word(MUL_PEER_SIG, "mul_abort: context 1 signature");
    expect_all_compared("mul_abort");
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_mul_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_mul_distance distance;
    ak_test_mul_switch   switch_test;
    ak_test_mul_abort    abort_test;

    case (name)
      "mul_distance": begin distance = new(env); return distance; end
      "mul_switch":   begin switch_test = new(env); return switch_test; end
      "mul_abort":    begin abort_test = new(env); return abort_test; end
      default:        return ak_tb_leave_tests::create(name, env);
    endcase
  endfunction

endclass
