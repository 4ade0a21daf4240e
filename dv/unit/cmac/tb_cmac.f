-f rtl/cmac/cmac.f
dv/unit/cmac/tb_cmac.sv
