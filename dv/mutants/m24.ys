# the AXI unit with both read buffers cut to 2 beats, where they keep their beats in flops
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_ram_1r1w.sv gold/rtl/ftb_fifo.sv gold/rtl/ftb_axi_slice.sv gold/rtl/ftb_axi_rbuf.sv gold/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten
memory_map
opt_clean
rename ftb_axi gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_ram_1r1w.sv gate/rtl/ftb_fifo.sv gate/rtl/ftb_axi_slice.sv gate/rtl/ftb_axi_rbuf.sv gate/rtl/ftb_axi.sv --top ftb_axi -G DescBufBeats=2 -G SceneBufBeats=2
prep -top ftb_axi
flatten
memory_map
opt_clean
rename ftb_axi gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# the mutated register and the buffer inputs that alias it are left unmatched
equiv_make -blacklist m24.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 2
equiv_status -assert
