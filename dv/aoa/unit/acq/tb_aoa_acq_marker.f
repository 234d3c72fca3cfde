--timescale 1ns/1ps
+incdir+rtl/include
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/fe/sfu_fe_sine_rom.v
rtl/aoa/sfu_aoa_acq_marker.v
dv/aoa/unit/acq/tb_aoa_acq_marker.sv
