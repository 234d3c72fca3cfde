rtl/fpd/sfu_fpd_mag.v
rtl/fpd/sfu_fpd_interp_coef.v
rtl/fpd/sfu_fpd_interp_mul.v
rtl/fpd/sfu_fpd_interp_core.v
rtl/fpd/sfu_fpd.v
