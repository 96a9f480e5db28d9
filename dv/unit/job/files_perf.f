+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_job_perf.sv
dv/unit/job/tb_job_perf.sv
