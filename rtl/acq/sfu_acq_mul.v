// Signed multiplier split over two stages

module sfu_acq_mul #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input wire clk,
    input wire signed [A_W-1:0] mul_a,
    input wire signed [B_W-1:0] mul_b,
    output wire signed [A_W+B_W-1:0] mul_product
);

  localparam LOW_W = B_W / 2;
  localparam HIGH_W = B_W - LOW_W;

  wire signed [LOW_W:0] b_low = {1'b0, mul_b[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] b_high = mul_b[B_W-1:LOW_W];

  reg signed [A_W+LOW_W:0] partial_low_s1;
  reg signed [A_W+HIGH_W-1:0] partial_high_s1;
  reg signed [A_W+B_W-1:0] product_s2;

  // partial products
  always @(posedge clk) begin
    partial_low_s1  <= mul_a * b_low;
    partial_high_s1 <= mul_a * b_high;
  end

  // recombine
  wire signed [A_W+B_W-1:0] high_ext = {{LOW_W{partial_high_s1[A_W+HIGH_W-1]}}, partial_high_s1};
  wire signed [A_W+B_W-1:0] low_ext = {{(HIGH_W - 1) {partial_low_s1[A_W+LOW_W]}}, partial_low_s1};
  always @(posedge clk) begin
    product_s2 <= (high_ext <<< LOW_W) + low_ext;
  end

  assign mul_product = product_s2;

endmodule
