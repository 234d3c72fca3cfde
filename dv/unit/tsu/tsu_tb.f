+incdir+rtl/include
-f rtl/tsu.f
-f rtl/tsu/checkers.f
dv/unit/tsu/tb_tsu.sv
