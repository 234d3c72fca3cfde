+incdir+rtl/include
rtl/acq/sfu_acq_tree.v
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/acq/sfu_acq_corr.v
rtl/acq/sfu_acq_detect.v
rtl/acq/sfu_acq_cfo.v
rtl/acq/sfu_acq_delay.v
rtl/acq/sfu_acq_grid.v
rtl/acq/sfu_acq_accum.v
rtl/acq/sfu_acq_ctrl.v
rtl/acq/sfu_acq.v
