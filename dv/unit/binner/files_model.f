+incdir+rtl
rtl/ftb_pkg.sv
dv/unit/binner/binner_model.sv
dv/unit/binner/binner_ref_pkg.sv
dv/unit/binner/tb_binner.sv
