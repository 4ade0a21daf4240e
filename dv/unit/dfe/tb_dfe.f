-f rtl/dfe/ak_dfe.f
dv/unit/dfe/dfe_tb_pkg.sv
dv/unit/dfe/tb_dfe.sv
