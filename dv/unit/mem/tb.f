-f rtl/mem/ak_mem.f
dv/unit/mem/tb_mem.sv
