rtl/tsu/sfu_tsu_div.v
rtl/tsu/sfu_tsu_buffers.v
rtl/tsu/sfu_tsu.v
