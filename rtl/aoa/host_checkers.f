rtl/aoa/sfu_aoa_host_checker.sv
