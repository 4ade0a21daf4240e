rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/common/ak_job_queue.sv
rtl/vit/ak_vit_pkg.sv
rtl/vit/ak_vit_bm.sv
rtl/vit/ak_vit_acs.sv
rtl/vit/ak_vit_best.sv
rtl/vit/ak_vit_trace.sv
rtl/vit/ak_vit_check.sv
rtl/vit/ak_vit_ctl.sv
rtl/vit/ak_vit.sv
