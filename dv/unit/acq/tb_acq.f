+incdir+rtl/include
+incdir+dv/unit/acq
-f rtl/common.f
-f rtl/acq.f
-f rtl/acq_checker.f
dv/unit/acq/tb_acq.sv
