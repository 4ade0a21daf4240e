rtl/common/ak_pkg.sv
rtl/calu/ak_calu_pkg.sv
rtl/common/ak_job_queue.sv
rtl/calu/ak_calu_sine.sv
rtl/calu/ak_calu_nco.sv
rtl/calu/ak_calu_cordic.sv
rtl/calu/ak_calu_demap.sv
rtl/calu/ak_calu_dp.sv
rtl/calu/ak_calu_ctl.sv
rtl/calu/ak_calu.sv
