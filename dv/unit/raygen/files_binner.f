+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_binner.sv
dv/unit/raygen/tb_binner.sv
