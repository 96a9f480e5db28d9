[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
timeout 1200

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FTB_NO_ASSERT -I rtl rtl/ftb_pkg.sv rtl/ftb_axi_slice.sv rtl/ftb_ram_1r1w.sv rtl/ftb_fifo.sv rtl/ftb_tagmgr_slot.sv rtl/ftb_tagmgr_drain.sv rtl/ftb_tagmgr.sv ftb_formal_tagmgr.sv --top ftb_formal_tagmgr
prep -top ftb_formal_tagmgr
flatten
memory_map
opt -full

[files]
rtl rtl
ftb_formal_tagmgr.sv dv/formal/ftb_formal_tagmgr.sv
ftb_formal_reset.svh dv/formal/ftb_formal_reset.svh
