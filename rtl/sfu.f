+incdir+rtl/include
-f rtl/common.f
-f rtl/fe.f
-f rtl/acq.f
-f rtl/fft.f
-f rtl/fpd.f
-f rtl/tsu.f
-f rtl/rng.f
-f rtl/trk.f
-f rtl/host.f
rtl/sfu_top.v
