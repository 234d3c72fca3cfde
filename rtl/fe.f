+incdir+rtl/include
rtl/fe/sfu_fe_sine_rom.v
rtl/fe/sfu_fe_derotator.v
rtl/fe/sfu_fe_dc.v
rtl/fe/sfu_fe_timebase.v
rtl/fe/sfu_fe.v
