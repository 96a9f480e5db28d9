# the marcher's position stage, alone
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_marcher_pos.sv --top ftb_marcher_pos
prep -top ftb_marcher_pos
flatten
memory_map
opt_clean
rename ftb_marcher_pos gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_marcher_pos.sv --top ftb_marcher_pos
prep -top ftb_marcher_pos
flatten
memory_map
opt_clean
rename ftb_marcher_pos gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# every register and net is matched
equiv_make -blacklist m84.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
