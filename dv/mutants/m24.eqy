[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_ram_1r1w.sv gold/rtl/ftb_fifo.sv gold/rtl/ftb_axi_slice.sv gold/rtl/ftb_axi_rbuf.sv gold/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_ram_1r1w.sv gate/rtl/ftb_fifo.sv gate/rtl/ftb_axi_slice.sv gate/rtl/ftb_axi_rbuf.sv gate/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten

# the read data register differs in idle cycles, so it and its valid are compared through
# the buffers that take it
[match ftb_axi]
gold-nomatch r_q*
gate-nomatch r_q*
gold-nomatch r_valid_q*
gate-nomatch r_valid_q*
gold-nomatch *push_data_i*
gate-nomatch *push_data_i*
gold-nomatch *u_fifo.in_i*
gate-nomatch *u_fifo.in_i*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
