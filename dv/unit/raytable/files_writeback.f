+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_writeback_drain.sv
rtl/ftb_writeback.sv
dv/unit/raytable/tb_writeback.sv
