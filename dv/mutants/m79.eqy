# the tag manager's drain at its default size, alone
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_tagmgr_drain.sv --top ftb_tagmgr_drain
prep -top ftb_tagmgr_drain
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_tagmgr_drain.sv --top ftb_tagmgr_drain
prep -top ftb_tagmgr_drain
flatten
memory_map
opt_expr

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_tagmgr_drain]
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
