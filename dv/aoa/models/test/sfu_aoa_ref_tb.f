+incdir+dv/models
+incdir+dv/aoa/models
dv/models/sfu_models_pkg.sv
dv/aoa/models/sfu_aoa_ref_pkg.sv
dv/aoa/models/test/sfu_aoa_ref_tb.sv
