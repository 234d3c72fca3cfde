--timescale 1ns/1ps
-f dv/aoa/tb/bench.f
dv/gl/sfu_aoa.sv
dv/aoa/tb/tb.sv
