rtl/aoa/sfu_aoa_fe_checker.sv
