# the FP16 adder, alone
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_fp16_add.sv --top ftb_fp16_add
prep -top ftb_fp16_add
flatten
memory_map
opt_clean
rename ftb_fp16_add gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_fp16_add.sv --top ftb_fp16_add
prep -top ftb_fp16_add
flatten
memory_map
opt_clean
rename ftb_fp16_add gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# the leading zero count and the shifted sum are left unmatched, because both differ only while
# the sum carries out, where the normalize takes neither
equiv_make -blacklist m61.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
