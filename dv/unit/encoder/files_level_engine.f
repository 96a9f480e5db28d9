+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_fp16_mul.sv
rtl/ftb_fp16_add.sv
rtl/ftb_fp16_from_fixed.sv
rtl/ftb_level_engine.sv
dv/unit/encoder/tb_level_engine.sv
