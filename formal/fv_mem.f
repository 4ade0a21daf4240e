-f rtl/mem/ak_mem.f
formal/ak_fv_mem.sv
formal/tb_fv_mem.sv
