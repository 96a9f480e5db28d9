# the camera stage of one ray generator lane, alone
read_slang -D FTB_NO_ASSERT -I gold/rtl gold/rtl/ftb_pkg.sv gold/rtl/ftb_raygen_pkg.sv gold/rtl/ftb_raygen_coord.sv gold/rtl/ftb_raygen_rotate.sv gold/rtl/ftb_raygen_camera.sv --top ftb_raygen_camera
prep -top ftb_raygen_camera
flatten
memory_map
opt_clean
rename ftb_raygen_camera gold
design -stash gold

read_slang -D FTB_NO_ASSERT -I gate/rtl gate/rtl/ftb_pkg.sv gate/rtl/ftb_raygen_pkg.sv gate/rtl/ftb_raygen_coord.sv gate/rtl/ftb_raygen_rotate.sv gate/rtl/ftb_raygen_camera.sv --top ftb_raygen_camera
prep -top ftb_raygen_camera
flatten
memory_map
opt_clean
rename ftb_raygen_camera gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# every register and net is matched
equiv_make -blacklist m42.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
