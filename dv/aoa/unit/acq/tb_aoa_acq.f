+incdir+rtl/include
+incdir+dv/unit/acq
+incdir+dv/aoa/unit/acq
+incdir+dv/aoa/models
-f dv/aoa/unit/acq/aoa_acq_rtl.f
rtl/aoa/sfu_aoa_acq_checker.sv
dv/aoa/unit/acq/tb_aoa_acq.sv
