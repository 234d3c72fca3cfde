--timescale 1ns/1ps
-f rtl/aoa.f
-f rtl/aoa/checkers.f
-f dv/aoa/tb/bench.f
dv/aoa/tb/tb.sv
