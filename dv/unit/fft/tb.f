--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/common.f
-f rtl/fft.f
-f rtl/fft/checkers.f
dv/unit/fft/tb_sfu_fft.sv
