rtl/aoa/sfu_aoa_cal_checker.sv
