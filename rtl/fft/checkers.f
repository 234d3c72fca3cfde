rtl/fft/sfu_fft_checker.sv
rtl/fft/sfu_fft_sched_checker.sv
