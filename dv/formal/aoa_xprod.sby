# Close-to-done time, rings and sums of the angle block's cross products at N = 256, W = 16, bounded
[tasks]
done
sums

[options]
mode bmc
done: depth 240
sums: depth 240

[engines]
abc bmc3

[script]
done: read_slang -I. -G DONE=1 -f files.f --top sfu_aoa_xprod_formal
sums: read_slang -I. -G DATA=1 -f files.f --top sfu_aoa_xprod_formal
prep -top sfu_aoa_xprod_formal
flatten
opt_clean -purge

[file files.f]
sfu_acq_add.v
sfu_acq_mul.v
sfu_aoa_xprod.v
sfu_aoa_xprod_formal.sv

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_derived.vh
../../rtl/include/sfu_aoa.vh
../../rtl/acq/sfu_acq_add.v
../../rtl/acq/sfu_acq_mul.v
../../rtl/aoa/sfu_aoa_xprod.v
sfu_aoa_xprod_formal.sv
