+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_exp2.sv
rtl/ftb_compositor.sv
dv/unit/compositor/tb_compositor.sv
