# the marcher's position stage, alone
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_marcher_pos.sv --top ftb_marcher_pos
prep -top ftb_marcher_pos
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_marcher_pos.sv --top ftb_marcher_pos
prep -top ftb_marcher_pos
flatten
memory_map
opt_expr

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_marcher_pos]
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
