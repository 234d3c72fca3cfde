# Bank groups of the pass sequencer, unbounded
[tasks]
n64
n128
n256

[options]
mode prove

[engines]
abc pdr

[script]
n64: read_slang -I. -G FFT_N=64 sfu_fft_seq.v sfu_fft_seq_props.sv --top sfu_fft_seq_props
n128: read_slang -I. -G FFT_N=128 sfu_fft_seq.v sfu_fft_seq_props.sv --top sfu_fft_seq_props
n256: read_slang -I. -G FFT_N=256 sfu_fft_seq.v sfu_fft_seq_props.sv --top sfu_fft_seq_props
prep -top sfu_fft_seq_props

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_derived.vh
../../rtl/include/sfu_fft.vh
../../rtl/fft/sfu_fft_seq.v
sfu_fft_seq_props.sv
