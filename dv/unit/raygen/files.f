+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_raygen_pkg.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_fifo.sv
rtl/ftb_rsqrt_seed.sv
rtl/ftb_recip_seed.sv
rtl/ftb_raygen_delay.sv
rtl/ftb_raygen_coord.sv
rtl/ftb_raygen_rotate.sv
rtl/ftb_raygen_row.sv
rtl/ftb_raygen_camera.sv
rtl/ftb_raygen_newton_scale.sv
rtl/ftb_raygen_rsqrt.sv
rtl/ftb_raygen_norm.sv
rtl/ftb_raygen_recip.sv
rtl/ftb_raygen_slab.sv
rtl/ftb_raygen_start.sv
rtl/ftb_raygen_recip_step.sv
rtl/ftb_raygen_lane.sv
rtl/ftb_raygen_rate.sv
rtl/ftb_raygen.sv
dv/unit/raygen/tb_raygen.sv
