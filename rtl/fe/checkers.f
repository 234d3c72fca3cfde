rtl/fe/sfu_fe_checker.sv
