// =============================================================================
// ak_tb_pkg.sv : top-level testbench classes
// =============================================================================

package ak_tb_pkg;
  import ak_pkg::*;

`ifdef AK_TB_MODEL
`include "ak_model_dpi.svh"
`endif

`include "ak_tb_log.svh"
`include "ak_tb_regs.svh"
`include "ak_tb_cfg.svh"
`include "ak_tb_model.svh"
`include "ak_tb_invariant.svh"
`include "ak_tb_apb.svh"
`include "ak_tb_axi.svh"
`include "ak_tb_sample.svh"
`include "ak_tb_capture.svh"
`include "ak_tb_monitor.svh"
`include "ak_tb_scoreboard.svh"
`include "ak_tb_env.svh"
`include "ak_tb_test.svh"
`include "ak_tb_tests_bus.svh"
`include "ak_tb_agen.svh"
`include "ak_tb_tests_leave.svh"
`include "ak_tb_tests_mul.svh"
`include "ak_tb_tests_own_abort.svh"
`include "ak_tb_tests_ring_abort.svh"
`include "ak_tb_tests_abort.svh"
`include "ak_tb_tests_top.svh"
`include "ak_tb_tests_dfe.svh"
`include "ak_tb_tests_vit.svh"
`include "ak_tb_tests_workload.svh"
`include "ak_tb_tests_regs.svh"
`include "ak_tb_tests_fw.svh"

endpackage
