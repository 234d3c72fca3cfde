--timescale 1ns/1ps
+incdir+dv/aoa/unit/angle
-f dv/aoa/unit/angle/angle_rtl.f
-f rtl/aoa/checkers.f
dv/aoa/unit/angle/tb_aoa_angle.sv
