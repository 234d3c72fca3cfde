rtl/trk/sfu_trk_checker.sv
