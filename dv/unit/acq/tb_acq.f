+incdir+rtl/include
+incdir+dv/unit/acq
-f rtl/common.f
-f rtl/acq.f
-f rtl/acq/checkers.f
dv/unit/acq/tb_acq.sv
