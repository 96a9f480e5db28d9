+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_fp16_from_fixed.sv
rtl/ftb_raytable_lane.sv
rtl/ftb_raytable_finalize.sv
rtl/ftb_raytable.sv
dv/unit/raytable/raytable_ref_pkg.sv
dv/unit/raytable/tb_raytable.sv
