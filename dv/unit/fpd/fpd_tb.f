+incdir+rtl/include
-f rtl/fpd.f
-f rtl/fpd/checkers.f
dv/unit/fpd/tb_fpd.sv
