-Idv/tb
dv/tb/ftb_tb_if.sv
dv/tb/ftb_tb_pkg.sv
dv/formal/ftb_props.sv
dv/tb/tb_top.sv
dv/tb/ftb_tb_roundtrip.sv
dv/coverage/ftb_cover.sv
