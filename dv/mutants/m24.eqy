# the AXI unit with both read buffers cut to 2 beats, where they keep their beats in flops
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_ram_1r1w.sv gold/rtl/ftb_fifo.sv gold/rtl/ftb_axi_slice.sv gold/rtl/ftb_axi_rbuf.sv gold/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_ram_1r1w.sv gate/rtl/ftb_fifo.sv gate/rtl/ftb_axi_slice.sv gate/rtl/ftb_axi_rbuf.sv gate/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten
memory_map
opt_expr

# the mutated register and the buffer inputs that alias it are left unmatched
[match ftb_axi]
gold-nomatch r_q
gate-nomatch r_q
gold-nomatch *.push_data_i
gate-nomatch *.push_data_i
gold-nomatch *.u_fifo.in_i
gate-nomatch *.u_fifo.in_i

# so are the valid register and the pushes it drives, so that every partition that stores the
# data register also holds both copies of its valid
gold-nomatch r_valid_q
gate-nomatch r_valid_q
gold-nomatch *.push_i
gate-nomatch *.push_i
gold-nomatch *.u_fifo.in_valid_i
gate-nomatch *.u_fifo.in_valid_i
gold-nomatch *.u_fifo.push
gate-nomatch *.u_fifo.push

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_axi]
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
