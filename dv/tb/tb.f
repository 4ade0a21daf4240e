// =============================================================================
// tb.f : top-level testbench sources, after the design's list
// =============================================================================
+incdir+dv/tb
+incdir+dv/model
dv/tb/ak_tb_pkg.sv
dv/tb/ak_sys_if.sv
dv/tb/ak_apb_if.sv
dv/tb/ak_axi_if.sv
dv/tb/ak_sample_if.sv
dv/tb/ak_trace_if.sv
dv/tb/tb.sv
