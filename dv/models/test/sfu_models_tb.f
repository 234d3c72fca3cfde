+incdir+dv/models
dv/models/sfu_models_pkg.sv
dv/models/test/sfu_models_tb.sv
