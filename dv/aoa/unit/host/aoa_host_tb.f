+incdir+rtl/include
+incdir+dv/aoa/unit/host
-f rtl/aoa/host.f
-f rtl/aoa/host_checkers.f
dv/aoa/unit/host/aoa_host_if.sv
dv/aoa/unit/host/tb_aoa_host.sv
