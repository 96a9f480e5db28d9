[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
cover: mode cover
cover: depth 24
timeout 1200

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FTB_NO_ASSERT -I rtl rtl/ftb_pkg.sv rtl/ftb_fp16_from_fixed.sv rtl/ftb_ram_1r1w.sv rtl/ftb_fifo.sv rtl/ftb_raytable_finalize.sv rtl/ftb_raytable_lane.sv rtl/ftb_raytable.sv ftb_formal_raytable.sv --top ftb_formal_raytable
prep -top ftb_formal_raytable
flatten
memory_map
opt -full
splitcells
opt_clean

[files]
rtl rtl
ftb_formal_raytable.sv dv/formal/ftb_formal_raytable.sv
ftb_formal_reset.svh dv/formal/ftb_formal_reset.svh
