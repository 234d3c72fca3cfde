--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/aoa/unit/angle
rtl/aoa/sfu_aoa_cordic.v
dv/aoa/unit/angle/tb_aoa_cordic.sv
