-f rtl/mem/ak_mem.f
rtl/cmac/ak_cmac_pkg.sv
rtl/cmac/ak_cmac_twiddle.sv
rtl/common/ak_job_queue.sv
rtl/cmac/ak_cmac_acc.sv
rtl/cmac/ak_cmac_result.sv
rtl/cmac/ak_cmac_mul.sv
rtl/cmac/ak_cmac_dp.sv
rtl/cmac/ak_cmac_check.sv
rtl/cmac/ak_cmac_strm.sv
rtl/cmac/ak_cmac_ctl.sv
rtl/cmac/ak_cmac.sv
dv/unit/cmac/tb_cmac_mem.sv
