+incdir+dv/unit/fe
-f rtl/common.f
-f rtl/fe.f
-f rtl/fe/checkers.f
dv/unit/fe/ram_1r1w_bench.sv
dv/unit/fe/ram_sp_bench.sv
dv/unit/fe/tb_sfu_fe.sv
