rtl/tsu/sfu_tsu_checker.sv
