rtl/common/ak_pkg.sv
rtl/ctl/ak_ctl_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/ctl/ak_ctl_rvc.sv
rtl/ctl/ak_ctl_decode.sv
rtl/ctl/ak_ctl_fetch.sv
rtl/ctl/ak_ctl_regfile.sv
rtl/ctl/ak_ctl_div.sv
rtl/ctl/ak_ctl_tcm.sv
rtl/ctl/ak_ctl_ctx.sv
rtl/ctl/ak_ctl_issue.sv
rtl/ctl/ak_ctl_ex.sv
rtl/ctl/ak_ctl_exec.sv
rtl/ctl/ak_ctl_mem.sv
rtl/ctl/ak_ctl_leave.sv
rtl/ctl/ak_ctl_stages.sv
rtl/ctl/ak_ctl.sv
