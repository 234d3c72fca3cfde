rtl/host/sfu_host_fifo.v
rtl/host/sfu_host_readout.v
rtl/host/sfu_host_apb_decode.v
rtl/host/sfu_host_apb_read.v
rtl/host/sfu_host_apb_cfg.v
rtl/host/sfu_host_apb_cmd.v
rtl/host/sfu_host_apb.v
rtl/host/sfu_host.v
