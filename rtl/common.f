rtl/common/sfu_reset_sync.v
rtl/common/sfu_ram_1r1w.v
rtl/common/sfu_ram_sp.v
rtl/common/sfu_div.v
rtl/common/sfu_div_pool.v
