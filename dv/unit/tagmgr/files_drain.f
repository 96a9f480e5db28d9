+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_tagmgr_drain.sv
dv/unit/tagmgr/tb_tagmgr_drain.sv
