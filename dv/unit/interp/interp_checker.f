rtl/fpd/sfu_fpd_interp_checker.sv
