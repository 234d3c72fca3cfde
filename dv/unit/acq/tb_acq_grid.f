+incdir+rtl/include
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/acq/sfu_acq_grid.v
dv/unit/acq/tb_acq_grid.sv
