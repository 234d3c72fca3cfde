--timescale 1ns/1ps
-f rtl/common.f
dv/unit/rngtrk/sfu_div_tb.sv
