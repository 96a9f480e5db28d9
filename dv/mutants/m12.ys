# compositor at full size, its read tag taken under the read valid (ftb_equiv_compositor.sv)
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_exp2.sv gold/rtl/ftb_compositor.sv gold/ftb_equiv_compositor.sv --top ftb_equiv_compositor
prep -top ftb_equiv_compositor
flatten
memory_map
opt_clean
rename ftb_equiv_compositor gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_exp2.sv gate/rtl/ftb_compositor.sv gate/ftb_equiv_compositor.sv --top ftb_equiv_compositor
prep -top ftb_equiv_compositor
flatten
memory_map
opt_clean
rename ftb_equiv_compositor gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# the mutated register and the port it drives are left unmatched
equiv_make -blacklist m12.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
