+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_fp16_mul.sv
rtl/ftb_fp16_add.sv
rtl/ftb_fp16_from_fixed.sv
rtl/ftb_ram_sp.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_level_engine.sv
rtl/ftb_encoder.sv
rtl/ftb_feature_store.sv
dv/unit/encoder/tb_encoder.sv
