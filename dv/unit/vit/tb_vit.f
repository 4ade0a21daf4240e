-f rtl/vit/ak_vit.f
dv/unit/vit/tb_vit.sv
