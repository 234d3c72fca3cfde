+incdir+rtl/include
rtl/common/sfu_div.v
rtl/aoa/sfu_aoa_add.v
rtl/aoa/sfu_aoa_factor_mul.v
rtl/aoa/sfu_aoa_cordic.v
rtl/aoa/sfu_aoa_angle_search.v
rtl/aoa/sfu_aoa_angle_map.v
rtl/aoa/sfu_aoa_angle_quality.v
rtl/aoa/sfu_aoa_cal.v
rtl/aoa/sfu_aoa_angle.v
