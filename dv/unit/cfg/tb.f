-f rtl/cfg/cfg.f
dv/unit/cfg/tb_cfg.sv
