// Signed multiplier over three stages, partial products, pair sums, product

module sfu_fpd_interp_mul #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    clk,
    interp_mul_a,
    interp_mul_b,
    interp_mul_product_s3
);

  // The second operand is cut into four parts, the top one signed. Two
  // halves of 8 bits missed the clock behind the operand fan-out.
  localparam PARTS = 4;
  localparam PART_W = B_W / PARTS;
  localparam TOP_W = B_W - (PARTS - 1) * PART_W;
  localparam LOW_PRODUCT_W = A_W + PART_W + 1;
  localparam TOP_PRODUCT_W = A_W + TOP_W;
  localparam PRODUCT_W = A_W + B_W;

  input wire clk;
  input wire [A_W-1:0] interp_mul_a;
  input wire [B_W-1:0] interp_mul_b;
  output reg [PRODUCT_W-1:0] interp_mul_product_s3;

  wire [PARTS*PRODUCT_W-1:0] interp_mul_terms;

  // partial products, the low parts taken as unsigned
  genvar part;
  generate
    for (part = 0; part < PARTS - 1; part = part + 1) begin : g_part
      wire signed [PART_W:0] interp_mul_slice;
      reg signed [LOW_PRODUCT_W-1:0] interp_mul_part_s1;

      assign interp_mul_slice = {1'b0, interp_mul_b[part*PART_W+:PART_W]};

      always @(posedge clk) begin
        interp_mul_part_s1 <= $signed(interp_mul_a) * interp_mul_slice;
      end

      assign interp_mul_terms[part*PRODUCT_W+:PRODUCT_W] = {
        {(PRODUCT_W - LOW_PRODUCT_W) {interp_mul_part_s1[LOW_PRODUCT_W-1]}}, interp_mul_part_s1
      } << (part * PART_W);
    end
  endgenerate

  wire signed [TOP_W-1:0] interp_mul_top;
  reg signed [TOP_PRODUCT_W-1:0] interp_mul_top_s1;

  assign interp_mul_top = interp_mul_b[B_W-1-:TOP_W];

  always @(posedge clk) begin
    interp_mul_top_s1 <= $signed(interp_mul_a) * interp_mul_top;
  end

  assign interp_mul_terms[(PARTS-1)*PRODUCT_W+:PRODUCT_W] = {
    interp_mul_top_s1, {((PARTS - 1) * PART_W) {1'b0}}
  };

  // recombine
  // Four terms in one adder missed the clock at the top bits, so we add
  // them in pairs first.
  reg [PRODUCT_W-1:0] interp_mul_low_pair_s2;
  reg [PRODUCT_W-1:0] interp_mul_high_pair_s2;

  always @(posedge clk) begin
    interp_mul_low_pair_s2 <= interp_mul_terms[0+:PRODUCT_W] + interp_mul_terms[PRODUCT_W+:PRODUCT_W];
    interp_mul_high_pair_s2 <= interp_mul_terms[2*PRODUCT_W+:PRODUCT_W] +
        interp_mul_terms[3*PRODUCT_W+:PRODUCT_W];
  end

  always @(posedge clk) begin
    interp_mul_product_s3 <= interp_mul_low_pair_s2 + interp_mul_high_pair_s2;
  end

endmodule
