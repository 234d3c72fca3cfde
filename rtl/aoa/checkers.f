rtl/aoa/sfu_aoa_fe_checker.sv
rtl/aoa/sfu_aoa_acq_checker.sv
rtl/aoa/sfu_aoa_taps_checker.sv
rtl/aoa/sfu_aoa_xprod_checker.sv
rtl/aoa/sfu_aoa_angle_checker.sv
rtl/aoa/sfu_aoa_cal_checker.sv
rtl/aoa/sfu_aoa_host_checker.sv
