--timescale 1ns/1ps
-f rtl/sfu.f
-f rtl/sfu_checkers.f
+incdir+dv/tb
+incdir+dv/models
dv/models/sfu_models_pkg.sv
dv/tb/clk_rst_if.sv
dv/tb/apb_if.sv
dv/tb/adc_if.sv
dv/tb/dac_if.sv
dv/tb/axis_if.sv
dv/tb/probe_if.sv
dv/tb/sfu_tb_pkg.sv
dv/tb/tb.sv
