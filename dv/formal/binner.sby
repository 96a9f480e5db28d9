[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 1200

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FTB_NO_ASSERT -I rtl rtl/ftb_pkg.sv rtl/ftb_ram_1r1w.sv rtl/ftb_fifo.sv rtl/ftb_binner.sv ftb_formal_binner.sv --top ftb_formal_binner
prep -top ftb_formal_binner
flatten
memory_map
opt -full

[files]
rtl rtl
ftb_formal_binner.sv dv/formal/ftb_formal_binner.sv
ftb_formal_reset.svh dv/formal/ftb_formal_reset.svh
