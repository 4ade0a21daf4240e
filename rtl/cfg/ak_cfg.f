rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/cfg/ak_cfg_pkg.sv
rtl/cfg/ak_cfg_regs.sv
rtl/cfg/ak_cfg.sv
