+incdir+rtl/include
+incdir+dv/unit/fe
rtl/fe/sfu_fe_dc.v
rtl/fe/sfu_fe_timebase.v
rtl/aoa/sfu_aoa_fe.v
rtl/aoa/sfu_aoa_fe_checker.sv
dv/aoa/unit/fe/tb_sfu_aoa_fe.sv
