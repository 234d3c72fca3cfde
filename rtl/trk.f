rtl/trk/sfu_trk_age.v
rtl/trk/sfu_trk_loop.v
rtl/trk/sfu_trk.v
