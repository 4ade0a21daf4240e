-f rtl/calu/ak_calu.f
dv/unit/calu/tb_calu.sv
