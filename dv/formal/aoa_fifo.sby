# Order, single delivery and counted drops of the angle block's result FIFO, unbounded
[tasks]
d2
d4

[options]
mode prove

[engines]
abc pdr

[script]
d2: read_slang -I. -G FIFO_DEPTH=2 -f files.f --top sfu_aoa_fifo_formal
d4: read_slang -I. -G FIFO_DEPTH=4 -f files.f --top sfu_aoa_fifo_formal
prep -top sfu_aoa_fifo_formal
flatten
opt_clean -purge

[file files.f]
sfu_aoa_host_fifo.v
sfu_aoa_fifo_props.sv
sfu_aoa_fifo_formal.sv

[files]
../../rtl/include/sfu_defs.vh
../../rtl/include/sfu_aoa.vh
../../rtl/include/sfu_aoa_regs.vh
../../rtl/include/sfu_aoa_host.vh
../../rtl/aoa/sfu_aoa_host_fifo.v
sfu_aoa_fifo_props.sv
sfu_aoa_fifo_formal.sv
