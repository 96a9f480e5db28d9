-f rtl/ftb_rtl.f
dv/unit/binner/binner_ref_pkg.sv
dv/unit/binner/tb_binner.sv
