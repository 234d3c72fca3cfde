# Pass order, single writes and run length of the engine with its real pipeline
[tasks]
n64
n128
n256
free_n64
free_n128

[options]
mode bmc
n64: depth 606
n128: depth 818
n256: depth 1196
free_n64: depth 115
free_n128: depth 78

[engines]
abc bmc3

[script]
n64: read_slang -I. -G FFT_N=64 -G SCRIPTED=1 -G ABORT_CYCLE=167 -G CHECK_CYCLE=604 --top sfu_fft_sched_formal -f files.f
n128: read_slang -I. -G FFT_N=128 -G SCRIPTED=1 -G ABORT_CYCLE=227 -G CHECK_CYCLE=816 --top sfu_fft_sched_formal -f files.f
n256: read_slang -I. -G FFT_N=256 -G SCRIPTED=1 -G ABORT_CYCLE=333 -G CHECK_CYCLE=1194 --top sfu_fft_sched_formal -f files.f
free_n64: read_slang -I. -G FFT_N=64 --top sfu_fft_sched_formal -f files.f
free_n128: read_slang -I. -G FFT_N=128 --top sfu_fft_sched_formal -f files.f
prep -top sfu_fft_sched_formal
flatten
opt_clean -purge

[file files.f]
sfu_ram_1r1w.v
sfu_fft_twiddle_rom.v
sfu_fft_xbar.v
sfu_fft_bfly.v
sfu_fft_spectrum.v
sfu_fft_seq.v
sfu_fft.v
sfu_fft_sched_props.sv
sfu_fft_sched_formal.sv

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_derived.vh
../../rtl/include/sfu_fft.vh
../../rtl/common/sfu_ram_1r1w.v
../../rtl/fft/sfu_fft_twiddle_rom.v
../../rtl/fft/sfu_fft_xbar.v
../../rtl/fft/sfu_fft_bfly.v
../../rtl/fft/sfu_fft_spectrum.v
../../rtl/fft/sfu_fft_seq.v
../../rtl/fft/sfu_fft.v
sfu_fft_sched_props.sv
sfu_fft_sched_formal.sv
