rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/dma/ak_dma_pkg.sv
rtl/dma/ak_dma_ctx.sv
rtl/dma/ak_dma_arb.sv
rtl/dma/ak_dma_rd.sv
rtl/dma/ak_dma_wr.sv
rtl/dma/ak_dma.sv
