+incdir+rtl/include
-f dv/unit/interp/interp_rtl.f
-f dv/unit/interp/interp_checker.f
dv/unit/interp/tb_sfu_fpd_interp.sv
