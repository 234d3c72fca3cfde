--timescale 1ns/1ps
+incdir+dv/gl
dv/gl/tb_aoa_reset.sv
