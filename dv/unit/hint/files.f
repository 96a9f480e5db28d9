+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_raygen_pkg.sv
rtl/ftb_hint_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_axi_slice.sv
rtl/ftb_axi_rbuf.sv
rtl/ftb_axi.sv
rtl/ftb_raygen_rate.sv
rtl/ftb_hint_reader_fetch.sv
rtl/ftb_hint_reader_filter.sv
rtl/ftb_hint_reader.sv
dv/unit/hint/tb_hint.sv
