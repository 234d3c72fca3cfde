// ADC sample pair
interface adc_if (
    input logic clk
);
  logic valid;
  logic [7:0] i0;
  logic [7:0] q0;
  logic [7:0] i1;
  logic [7:0] q1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output valid;
    output i0;
    output q0;
    output i1;
    output q1;
  endclocking
endinterface
