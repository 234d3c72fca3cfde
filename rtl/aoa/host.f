rtl/aoa/sfu_aoa_host_apb.v
rtl/aoa/sfu_aoa_host_regs.v
rtl/aoa/sfu_aoa_host_fifo.v
rtl/aoa/sfu_aoa_host.v
