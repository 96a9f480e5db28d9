# one level engine of the encoder, alone
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_fp16_from_fixed.sv gold/rtl/ftb_fp16_mul.sv gold/rtl/ftb_fp16_add.sv gold/rtl/ftb_level_engine.sv --top ftb_level_engine
prep -top ftb_level_engine
flatten
memory_map
opt_clean
rename ftb_level_engine gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_fp16_from_fixed.sv gate/rtl/ftb_fp16_mul.sv gate/rtl/ftb_fp16_add.sv gate/rtl/ftb_level_engine.sv --top ftb_level_engine
prep -top ftb_level_engine
flatten
memory_map
opt_clean
rename ftb_level_engine gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# every register and net is matched
equiv_make -blacklist m56.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
