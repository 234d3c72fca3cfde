rtl/acq/sfu_acq_checker.sv
