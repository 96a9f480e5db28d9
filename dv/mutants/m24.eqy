# the AXI unit with both read buffers cut to 2 beats, where they keep their beats in flops, and
# its hint read data taken under the hint read valid (ftb_equiv_axi.sv)
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_ram_1r1w.sv gold/rtl/ftb_fifo.sv gold/rtl/ftb_axi_slice.sv gold/rtl/ftb_axi_rbuf.sv gold/rtl/ftb_axi.sv gold/ftb_equiv_axi.sv --top ftb_equiv_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_equiv_axi
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_ram_1r1w.sv gate/rtl/ftb_fifo.sv gate/rtl/ftb_axi_slice.sv gate/rtl/ftb_axi_rbuf.sv gate/rtl/ftb_axi.sv gate/ftb_equiv_axi.sv --top ftb_equiv_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_equiv_axi
flatten
memory_map
opt_expr

# the mutated register and the buffer inputs that alias it are left unmatched
[match ftb_equiv_axi]
gold-nomatch u_axi.r_q
gate-nomatch u_axi.r_q
gold-nomatch u_axi.hint_r_o
gate-nomatch u_axi.hint_r_o
gold-nomatch hint_data
gate-nomatch hint_data
gold-nomatch *.push_data_i
gate-nomatch *.push_data_i
gold-nomatch *.u_fifo.in_i
gate-nomatch *.u_fifo.in_i

# so are the valid register and the pushes it drives, so that every partition that stores the
# data register also holds both copies of its valid
gold-nomatch u_axi.r_valid_q
gate-nomatch u_axi.r_valid_q
gold-nomatch *.push_i
gate-nomatch *.push_i
gold-nomatch *.u_fifo.in_valid_i
gate-nomatch *.u_fifo.in_valid_i
gold-nomatch *.u_fifo.push
gate-nomatch *.u_fifo.push

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_equiv_axi]
bind hint_r_valid_o
bind u_axi.hint_r_valid_o
join *

# every partition goes to ABC's PDR through SymbiYosys; the SAT strategy finds no start state
# once the gate copy holds a register, and it passed a copy of m24 that is not equivalent
[strategy pdr]
use sby
engine abc pdr
