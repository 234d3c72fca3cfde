rtl/aoa/sfu_aoa_taps_checker.sv
