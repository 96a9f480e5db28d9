# the FP16 adder, alone
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_fp16_add.sv --top ftb_fp16_add
prep -top ftb_fp16_add
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_fp16_add.sv --top ftb_fp16_add
prep -top ftb_fp16_add
flatten
memory_map
opt_expr

# the leading zero count and the shifted sum differ only while the sum carries out, where the
# normalize takes neither, so they are proved inside the partitions that read them
[match ftb_fp16_add]
gold-nomatch lead_zeros
gate-nomatch lead_zeros
gold-nomatch shifted
gate-nomatch shifted

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_fp16_add]
join *

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
