--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/common.f
-f rtl/fe.f
-f rtl/acq.f
-f rtl/fft.f
-f rtl/fpd.f
-f rtl/tsu.f
-f rtl/rng.f
-f rtl/trk.f
-f rtl/host.f
dv/gl/sfu_top.sv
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
