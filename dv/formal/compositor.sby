[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 28
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
timeout 1200

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

# the transmittance after each sample is left free, so termination may fall on any
# composited sample and the arithmetic stays out of the proof
[script]
read_slang -D FTB_NO_ASSERT -I rtl rtl/ftb_pkg.sv rtl/ftb_exp2.sv rtl/ftb_compositor.sv ftb_formal_compositor.sv --top ftb_formal_compositor
prep -top ftb_formal_compositor
flatten
memory_map
opt -full
cutpoint w:u_compositor.l3_trans_next_q
opt_clean

[files]
rtl rtl
ftb_formal_compositor.sv dv/formal/ftb_formal_compositor.sv
ftb_formal_reset.svh dv/formal/ftb_formal_reset.svh
