# one level engine of the encoder, alone
[gold]
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_fp16_from_fixed.sv gold/rtl/ftb_fp16_mul.sv gold/rtl/ftb_fp16_add.sv gold/rtl/ftb_level_engine.sv --top ftb_level_engine
prep -top ftb_level_engine
flatten
memory_map
opt_expr

[gate]
read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_fp16_from_fixed.sv gate/rtl/ftb_fp16_mul.sv gate/rtl/ftb_fp16_add.sv gate/rtl/ftb_level_engine.sv --top ftb_level_engine
prep -top ftb_level_engine
flatten
memory_map
opt_expr

# all bits of a net in one partition, which keeps the solver runs few
[collect ftb_level_engine]
join *

# one partition for each FP16 multiplier and adder, which cuts the runs from about 1,800 to 160
[partition ftb_level_engine]
merge /(.*\.u_(mul|add))\..*/ /\1\..*/

# ABC's PDR for every partition, because eqy's SAT strategy has no start state once the gate copy
# of a partition holds a register, and can then pass a partition that differs
[strategy pdr]
use sby
engine abc pdr
