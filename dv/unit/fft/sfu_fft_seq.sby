# Unbounded proof of the sequencer's bank groups at N = 64 and 128
[tasks]
n64
n128

[options]
mode prove

[engines]
abc pdr

[script]
n64: read_slang -I. -G FFT_N=64 sfu_fft_seq.v sfu_fft_seq_props.sv --top sfu_fft_seq_props
n128: read_slang -I. -G FFT_N=128 sfu_fft_seq.v sfu_fft_seq_props.sv --top sfu_fft_seq_props
prep -top sfu_fft_seq_props

[files]
../../../rtl/include/sfu_defs.vh
../../../rtl/include/sfu_derived.vh
../../../rtl/include/sfu_fft.vh
../../../rtl/fft/sfu_fft_seq.v
sfu_fft_seq_props.sv
