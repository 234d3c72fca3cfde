-f rtl/fe/checkers.f
-f rtl/acq/checkers.f
-f rtl/fft/checkers.f
-f rtl/fpd/checkers.f
-f rtl/tsu/checkers.f
-f rtl/rng/checkers.f
-f rtl/trk/checkers.f
-f rtl/host/checkers.f
