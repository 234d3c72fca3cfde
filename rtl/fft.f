rtl/fft/sfu_fft_twiddle_rom.v
rtl/fft/sfu_fft_xbar.v
rtl/fft/sfu_fft_bfly.v
rtl/fft/sfu_fft_spectrum.v
rtl/fft/sfu_fft_seq.v
rtl/fft/sfu_fft.v
