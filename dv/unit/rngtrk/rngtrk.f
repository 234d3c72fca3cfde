--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/unit/rngtrk
-f rtl/rng.f
-f rtl/trk.f
-f rtl/rng_checker.f
-f rtl/trk_checker.f
dv/unit/rngtrk/sfu_rngtrk_tb.sv
