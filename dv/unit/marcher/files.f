+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_marcher_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_ram_sp.sv
rtl/ftb_fifo.sv
rtl/ftb_marcher_pos.sv
rtl/ftb_marcher_product.sv
rtl/ftb_marcher_skip.sv
rtl/ftb_marcher_turn.sv
rtl/ftb_marcher_lane.sv
rtl/ftb_marcher_walk.sv
rtl/ftb_marcher_occ.sv
rtl/ftb_marcher.sv
dv/unit/marcher/marcher_ref_pkg.sv
dv/unit/marcher/tb_marcher.sv
