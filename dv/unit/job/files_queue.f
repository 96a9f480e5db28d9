+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_job_perf.sv
rtl/ftb_job_loader.sv
rtl/ftb_job_queue.sv
rtl/ftb_job_regs.sv
rtl/ftb_job.sv
dv/unit/job/tb_job_queue.sv
