rtl/host/sfu_host_fifo.v
rtl/host/sfu_host_readout.v
rtl/host/sfu_host_apb.v
rtl/host/sfu_host.v
