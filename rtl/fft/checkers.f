rtl/fft/sfu_fft_checker.sv
