rtl/rng/sfu_rng_checker.sv
