// sfu_top and sfu_aoa together: rtl/sfu.f, then the files of rtl/aoa.f that it lacks
--timescale 1ns/1ps
-f rtl/sfu.f
rtl/aoa/sfu_aoa_fe.v
rtl/aoa/sfu_aoa_acq.v
rtl/aoa/sfu_aoa_acq_marker.v
rtl/aoa/sfu_aoa_acq_frame.v
rtl/aoa/sfu_aoa_taps_cell.v
rtl/aoa/sfu_aoa_taps.v
rtl/aoa/sfu_aoa_xprod.v
rtl/aoa/sfu_aoa_add.v
rtl/aoa/sfu_aoa_factor_mul.v
rtl/aoa/sfu_aoa_cordic.v
rtl/aoa/sfu_aoa_angle_search.v
rtl/aoa/sfu_aoa_angle_map.v
rtl/aoa/sfu_aoa_angle_quality.v
rtl/aoa/sfu_aoa_cal.v
rtl/aoa/sfu_aoa_angle.v
rtl/aoa/sfu_aoa_host_apb.v
rtl/aoa/sfu_aoa_host_regs.v
rtl/aoa/sfu_aoa_host_fifo.v
rtl/aoa/sfu_aoa_host.v
rtl/aoa/sfu_aoa.v
-f rtl/aoa/checkers.f
-f dv/aoa/tb/bench.f
dv/aoa/tb/tb_system.sv
