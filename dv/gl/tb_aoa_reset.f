--timescale 1ns/1ps
dv/gl/tb_aoa_reset.sv
