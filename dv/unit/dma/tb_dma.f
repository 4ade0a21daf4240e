-f rtl/mem/ak_mem.f
rtl/dma/ak_dma_pkg.sv
rtl/dma/ak_dma_ctx.sv
rtl/dma/ak_dma_arb.sv
rtl/dma/ak_dma_rd.sv
rtl/dma/ak_dma_wr.sv
rtl/dma/ak_dma.sv
+incdir+dv/tb
dv/tb/ak_tb_pkg.sv
dv/tb/ak_sys_if.sv
dv/tb/ak_apb_if.sv
dv/tb/ak_axi_if.sv
dv/tb/ak_sample_if.sv
dv/tb/ak_trace_if.sv
dv/unit/dma/tb_dma.sv
