rtl/host/sfu_host_checker.sv
