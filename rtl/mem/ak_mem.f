rtl/common/ak_pkg.sv
rtl/mem/ak_mem_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/mem/ak_mem_agen.sv
rtl/mem/ak_mem_bank.sv
rtl/mem/ak_mem_own_bank.sv
rtl/mem/ak_mem_own.sv
rtl/mem/ak_mem_scalar.sv
rtl/mem/ak_mem_xbar.sv
rtl/mem/ak_mem.sv
