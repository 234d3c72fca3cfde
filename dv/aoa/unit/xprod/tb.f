+incdir+rtl/include
+incdir+dv/aoa/unit/xprod
rtl/acq/sfu_acq_add.v
rtl/acq/sfu_acq_mul.v
rtl/aoa/sfu_aoa_taps_cell.v
rtl/aoa/sfu_aoa_taps.v
rtl/aoa/sfu_aoa_xprod.v
-f rtl/aoa/checkers.f
dv/aoa/unit/xprod/tb_aoa_xprod.sv
