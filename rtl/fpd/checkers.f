rtl/fpd/sfu_fpd_checker.sv
rtl/fpd/sfu_fpd_interp_checker.sv
