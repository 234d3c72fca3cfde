+incdir+rtl/include
rtl/acq/sfu_acq_tree.v
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/acq/sfu_acq_corr.v
rtl/acq/sfu_acq_detect.v
rtl/acq/sfu_acq_cfo.v
rtl/fe/sfu_fe_sine_rom.v
rtl/aoa/sfu_aoa_acq_marker.v
rtl/aoa/sfu_aoa_acq_frame.v
rtl/aoa/sfu_aoa_acq.v
