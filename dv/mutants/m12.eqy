# the compositor at full size, its read tag taken under the read valid (ftb_equiv_compositor.sv)
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_exp2.sv gold/rtl/ftb_compositor.sv gold/ftb_equiv_compositor.sv --top ftb_equiv_compositor
prep -top ftb_equiv_compositor
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_exp2.sv gate/rtl/ftb_compositor.sv gate/ftb_equiv_compositor.sv --top ftb_equiv_compositor
prep -top ftb_equiv_compositor
flatten
memory_map
opt_expr

# the mutated register and the port it drives are left unmatched
[match ftb_equiv_compositor]
gold-nomatch u_compositor.rb_rd_tag_q
gate-nomatch u_compositor.rb_rd_tag_q
gold-nomatch u_compositor.rb_rd_tag_o
gate-nomatch u_compositor.rb_rd_tag_o
gold-nomatch read_tag
gate-nomatch read_tag

# the read valid is no cut point, so the tag's partition holds both copies of the valid register
[collect ftb_equiv_compositor]
bind u_compositor.rb_rd_valid_q
bind u_compositor.rb_rd_valid_o
bind rb_rd_valid_o
# all bits of a net in one partition, which keeps the solver runs few
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
