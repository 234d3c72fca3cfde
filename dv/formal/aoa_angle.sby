# Done-to-push time of the angle block's angle unit at N = 256, W = 16, bounded
[options]
mode bmc
depth 100

[engines]
abc bmc3

[script]
read_slang -I. -f files.f --top sfu_aoa_angle_formal
prep -top sfu_aoa_angle_formal
flatten
opt_clean -purge

[file files.f]
sfu_div.v
sfu_aoa_add.v
sfu_aoa_factor_mul.v
sfu_aoa_cordic.v
sfu_aoa_angle_search.v
sfu_aoa_angle_map.v
sfu_aoa_angle_quality.v
sfu_aoa_cal.v
sfu_aoa_angle.v
sfu_aoa_angle_formal.sv

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_derived.vh
../../rtl/include/sfu_aoa.vh
../../rtl/include/sfu_aoa_angle.vh
../../rtl/common/sfu_div.v
../../rtl/aoa/sfu_aoa_add.v
../../rtl/aoa/sfu_aoa_factor_mul.v
../../rtl/aoa/sfu_aoa_cordic.v
../../rtl/aoa/sfu_aoa_angle_search.v
../../rtl/aoa/sfu_aoa_angle_map.v
../../rtl/aoa/sfu_aoa_angle_quality.v
../../rtl/aoa/sfu_aoa_cal.v
../../rtl/aoa/sfu_aoa_angle.v
sfu_aoa_angle_formal.sv
