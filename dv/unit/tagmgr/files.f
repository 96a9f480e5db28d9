+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_axi_slice.sv
rtl/ftb_tagmgr_slot.sv
rtl/ftb_tagmgr_drain.sv
rtl/ftb_tagmgr.sv
dv/unit/tagmgr/tb_tagmgr.sv
