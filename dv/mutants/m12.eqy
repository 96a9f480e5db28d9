[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_axi_slice.sv gold/rtl/ftb_ram_1r1w.sv gold/rtl/ftb_fifo.sv gold/rtl/ftb_exp2.sv gold/rtl/ftb_tagmgr_slot.sv gold/rtl/ftb_tagmgr_drain.sv gold/rtl/ftb_tagmgr.sv gold/rtl/ftb_compositor.sv gold/ftb_equiv_return.sv --top ftb_equiv_return
prep -top ftb_equiv_return
flatten

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_axi_slice.sv gate/rtl/ftb_ram_1r1w.sv gate/rtl/ftb_fifo.sv gate/rtl/ftb_exp2.sv gate/rtl/ftb_tagmgr_slot.sv gate/rtl/ftb_tagmgr_drain.sv gate/rtl/ftb_tagmgr.sv gate/rtl/ftb_compositor.sv gate/ftb_equiv_return.sv --top ftb_equiv_return
prep -top ftb_equiv_return
flatten

# the read tag differs in cycles without a read, which the compositor's own ports show,
# so it is compared through the return buffer that reads at it
[match ftb_equiv_return]
gold-nomatch *rb_rd_tag*
gate-nomatch *rb_rd_tag*
gold-nomatch *rb_rd_valid*
gate-nomatch *rb_rd_valid*
gold-nomatch *raddr_i*
gate-nomatch *raddr_i*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
