rtl/aoa/sfu_aoa_angle_checker.sv
rtl/aoa/sfu_aoa_cal_checker.sv
