# the FP16 multiplier, alone
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_fp16_mul.sv --top ftb_fp16_mul
prep -top ftb_fp16_mul
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_fp16_mul.sv --top ftb_fp16_mul
prep -top ftb_fp16_mul
flatten
memory_map
opt_expr

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_fp16_mul]
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
