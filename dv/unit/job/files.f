+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_ram_sp.sv
rtl/ftb_feature_store.sv
rtl/ftb_job_loader.sv
dv/unit/job/tb_job_loader.sv
