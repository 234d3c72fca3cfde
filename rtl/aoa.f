+incdir+rtl/include
rtl/common/sfu_reset_sync.v
rtl/common/sfu_div.v
rtl/fe/sfu_fe_sine_rom.v
rtl/fe/sfu_fe_dc.v
rtl/fe/sfu_fe_timebase.v
rtl/acq/sfu_acq_tree.v
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/acq/sfu_acq_corr.v
rtl/acq/sfu_acq_detect.v
rtl/acq/sfu_acq_cfo.v
rtl/aoa/sfu_aoa_fe.v
rtl/aoa/sfu_aoa_acq_marker.v
rtl/aoa/sfu_aoa_acq_frame.v
rtl/aoa/sfu_aoa_acq.v
rtl/aoa/sfu_aoa_taps_cell.v
rtl/aoa/sfu_aoa_taps.v
rtl/aoa/sfu_aoa_xprod.v
rtl/aoa/sfu_aoa_add.v
rtl/aoa/sfu_aoa_factor_mul.v
rtl/aoa/sfu_aoa_cordic.v
rtl/aoa/sfu_aoa_angle_search.v
rtl/aoa/sfu_aoa_angle_map.v
rtl/aoa/sfu_aoa_angle_quality.v
rtl/aoa/sfu_aoa_cal.v
rtl/aoa/sfu_aoa_angle.v
rtl/aoa/sfu_aoa_host_apb.v
rtl/aoa/sfu_aoa_host_regs.v
rtl/aoa/sfu_aoa_host_fifo.v
rtl/aoa/sfu_aoa_host.v
rtl/aoa/sfu_aoa.v
