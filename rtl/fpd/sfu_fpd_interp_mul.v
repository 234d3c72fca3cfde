// Signed multiplier over two stages, partial products then their sum

module sfu_fpd_interp_mul #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    clk,
    interp_mul_a,
    interp_mul_b,
    interp_mul_product_s2
);

  localparam LOW_W = B_W / 2;
  localparam HIGH_W = B_W - LOW_W;
  localparam PRODUCT_W = A_W + B_W;

  input wire clk;
  input wire [A_W-1:0] interp_mul_a;
  input wire [B_W-1:0] interp_mul_b;
  output reg [PRODUCT_W-1:0] interp_mul_product_s2;

  wire signed [LOW_W:0] interp_mul_low;
  wire signed [HIGH_W-1:0] interp_mul_high;
  reg signed [A_W+LOW_W:0] interp_mul_low_s1;
  reg signed [A_W+HIGH_W-1:0] interp_mul_high_s1;
  wire signed [PRODUCT_W-1:0] interp_mul_low_wide;
  wire signed [PRODUCT_W-1:0] interp_mul_high_wide;

  // low half taken as unsigned
  assign interp_mul_low  = {1'b0, interp_mul_b[LOW_W-1:0]};
  assign interp_mul_high = interp_mul_b[B_W-1:LOW_W];

  // partial products
  always @(posedge clk) begin
    interp_mul_low_s1  <= $signed(interp_mul_a) * interp_mul_low;
    interp_mul_high_s1 <= $signed(interp_mul_a) * interp_mul_high;
  end

  // recombine
  assign interp_mul_low_wide = {
    {(PRODUCT_W - A_W - LOW_W - 1) {interp_mul_low_s1[A_W+LOW_W]}}, interp_mul_low_s1
  };
  assign interp_mul_high_wide = {{LOW_W{interp_mul_high_s1[A_W+HIGH_W-1]}}, interp_mul_high_s1};

  always @(posedge clk) begin
    interp_mul_product_s2 <= (interp_mul_high_wide <<< LOW_W) + interp_mul_low_wide;
  end

endmodule
