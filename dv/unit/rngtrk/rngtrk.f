--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/unit/rngtrk
-f rtl/common.f
-f rtl/rng.f
-f rtl/trk.f
-f rtl/rng/checkers.f
-f rtl/trk/checkers.f
dv/unit/rngtrk/sfu_rngtrk_tb.sv
