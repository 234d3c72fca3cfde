+incdir+rtl/include
+incdir+dv/unit/host
-f rtl/host.f
-f rtl/host/checkers.f
dv/unit/host/host_unit_if.sv
dv/unit/host/tb_host.sv
