+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/models
+incdir+dv/aoa/models
+incdir+dv/aoa/tb
dv/models/sfu_models_pkg.sv
dv/aoa/models/sfu_aoa_ref_pkg.sv
dv/tb/clk_rst_if.sv
dv/tb/apb_if.sv
dv/tb/adc_if.sv
dv/aoa/tb/aoa_ctl_if.sv
dv/aoa/tb/sfu_aoa_tb_pkg.sv
