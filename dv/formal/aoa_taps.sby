# Period bases, slips and tap sums of the angle block's tap correlators at N = 256, W = 16
[tasks]
period
terms
runs
runs_unbounded

[options]
period: mode prove
period: depth 4
terms: mode prove
terms: depth 2
runs: mode bmc
runs: depth 262
runs_unbounded: mode prove

[engines]
period: smtbmc yices
terms: smtbmc bitwuzla
runs: abc bmc3
runs_unbounded: abc pdr

[script]
period: read_slang -I. -f files.f --top sfu_aoa_taps_formal
terms: read_slang -I. -G TERMS=1 -f files.f --top sfu_aoa_taps_formal
runs: read_slang -I. -G RUNS=1 -f files.f --top sfu_aoa_taps_formal
runs_unbounded: read_slang -I. -G RUNS=1 -f files.f --top sfu_aoa_taps_formal
prep -top sfu_aoa_taps_formal
flatten
opt_clean -purge

[file files.f]
sfu_aoa_taps_cell.v
sfu_aoa_taps.v
sfu_aoa_taps_formal.sv

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_derived.vh
../../rtl/include/sfu_aoa.vh
../../rtl/aoa/sfu_aoa_taps_cell.v
../../rtl/aoa/sfu_aoa_taps.v
sfu_aoa_taps_formal.sv
