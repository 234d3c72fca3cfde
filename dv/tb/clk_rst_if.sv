// Clock, reset and cycle count of the testbench
interface clk_rst_if (
    input logic clk
);
  logic   rst_n;
  longint cycle;

  // cycle c is the clock period during which this counter reads c
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input cycle;
    input rst_n;
  endclocking
endinterface
