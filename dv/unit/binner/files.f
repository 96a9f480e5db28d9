+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_sp.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_binner.sv
dv/unit/binner/binner_ref_pkg.sv
dv/unit/binner/tb_binner.sv
