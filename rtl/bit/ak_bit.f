rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/bit/ak_bit_pkg.sv
rtl/bit/ak_bit_deint_pkg.sv
rtl/common/ak_job_queue.sv
rtl/bit/ak_bit_ctl.sv
rtl/bit/ak_bit_oq.sv
rtl/bit/ak_bit_lfsr.sv
rtl/bit/ak_bit_word.sv
rtl/bit/ak_bit_deint_wr.sv
rtl/bit/ak_bit_deint_rd.sv
rtl/bit/ak_bit_deint_buf.sv
rtl/bit/ak_bit_deint.sv
rtl/bit/ak_bit.sv
