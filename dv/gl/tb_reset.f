--timescale 1ns/1ps
dv/gl/tb_reset.sv
