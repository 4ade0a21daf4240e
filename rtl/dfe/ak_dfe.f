rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/dfe/ak_dfe_pkg.sv
rtl/dfe/ak_dfe_det.sv
rtl/dfe/ak_dfe_chan.sv
rtl/dfe/ak_dfe.sv
