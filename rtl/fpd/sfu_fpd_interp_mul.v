// Signed multiplier over seven stages, from operand copies to the final add

module sfu_fpd_interp_mul #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    clk,
    fpd_interp_mul_a,
    fpd_interp_mul_b,
    fpd_interp_mul_product_s7
);

  // The second operand is cut into four unsigned parts of its low 15 bits,
  // the top one 3 bits wide, and the first operand into two bytes. Every
  // part and byte meets its own registered copy of the operands, which
  // keeps the fan-out of each operand bit near eight. The sign bit of the
  // second operand weighs -2^15 and enters as the inverted first operand
  // plus a carry.
  localparam PARTS = 4;
  localparam PART_W = (B_W - 1 + PARTS - 1) / PARTS;
  localparam TOP_W = B_W - 1 - (PARTS - 1) * PART_W;
  localparam BYTE_W = A_W / 2;
  localparam PRODUCT_W = A_W + B_W;
  localparam SIGN_SHIFT = B_W - 1;
  localparam HALF_W = PRODUCT_W / 2;

  input wire clk;
  input wire [A_W-1:0] fpd_interp_mul_a;
  input wire [B_W-1:0] fpd_interp_mul_b;
  output wire [PRODUCT_W-1:0] fpd_interp_mul_product_s7;

  wire [PARTS*PRODUCT_W-1:0] fpd_interp_mul_terms;

  // byte products of each part, then the part products
  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam WIDTH = (part == PARTS - 1) ? TOP_W : PART_W;
      localparam OWN_PRODUCT_W = A_W + WIDTH + 1;

      (* keep *) reg [A_W-1:0] fpd_interp_mul_a_s1;
      (* keep *) reg [WIDTH-1:0] fpd_interp_mul_slice_low_s1;
      (* keep *) reg [WIDTH-1:0] fpd_interp_mul_slice_high_s1;
      reg [BYTE_W+WIDTH-1:0] fpd_interp_mul_low_s2;
      reg [BYTE_W+WIDTH:0] fpd_interp_mul_high_s2;
      reg [OWN_PRODUCT_W-1:0] fpd_interp_mul_part_s3;

      always @(posedge clk) begin
        fpd_interp_mul_a_s1 <= fpd_interp_mul_a;
        fpd_interp_mul_slice_low_s1 <= fpd_interp_mul_b[part*PART_W+:WIDTH];
        fpd_interp_mul_slice_high_s1 <= fpd_interp_mul_b[part*PART_W+:WIDTH];
      end

      always @(posedge clk) begin
        fpd_interp_mul_low_s2 <= fpd_interp_mul_a_s1[BYTE_W-1:0] * fpd_interp_mul_slice_low_s1;
        fpd_interp_mul_high_s2 <= $signed(
            fpd_interp_mul_a_s1[A_W-1:BYTE_W]
        ) * $signed(
            {1'b0, fpd_interp_mul_slice_high_s1}
        );
      end

      always @(posedge clk) begin
        fpd_interp_mul_part_s3 <= {fpd_interp_mul_high_s2, {BYTE_W{1'b0}}} +
            {{(OWN_PRODUCT_W - BYTE_W - WIDTH) {1'b0}}, fpd_interp_mul_low_s2};
      end

      assign fpd_interp_mul_terms[part*PRODUCT_W+:PRODUCT_W] = {
        {(PRODUCT_W - OWN_PRODUCT_W) {fpd_interp_mul_part_s3[OWN_PRODUCT_W-1]}}, fpd_interp_mul_part_s3
      } << (part * PART_W);
    end
  endgenerate

  // sign row
  (* keep *) reg [A_W-1:0] fpd_interp_mul_sign_a_s1;
  reg fpd_interp_mul_sign_s1;
  reg [A_W-1:0] fpd_interp_mul_sign_row_s2;
  reg fpd_interp_mul_sign_s2;
  reg [A_W-1:0] fpd_interp_mul_sign_row_s3;
  reg fpd_interp_mul_sign_s3;

  always @(posedge clk) begin
    fpd_interp_mul_sign_a_s1 <= fpd_interp_mul_a;
    fpd_interp_mul_sign_s1 <= fpd_interp_mul_b[B_W-1];
    fpd_interp_mul_sign_row_s2 <= fpd_interp_mul_sign_s1 ? ~fpd_interp_mul_sign_a_s1 : {A_W{1'b0}};
    fpd_interp_mul_sign_s2 <= fpd_interp_mul_sign_s1;
    fpd_interp_mul_sign_row_s3 <= fpd_interp_mul_sign_row_s2;
    fpd_interp_mul_sign_s3 <= fpd_interp_mul_sign_s2;
  end

  // pair sums
  reg [PRODUCT_W-1:0] fpd_interp_mul_low_pair_s4;
  reg [PRODUCT_W-1:0] fpd_interp_mul_high_pair_s4;
  reg [A_W-1:0] fpd_interp_mul_sign_row_s4;
  reg fpd_interp_mul_sign_s4;

  always @(posedge clk) begin
    fpd_interp_mul_low_pair_s4 <= fpd_interp_mul_terms[0+:PRODUCT_W] + fpd_interp_mul_terms[PRODUCT_W+:PRODUCT_W];
    fpd_interp_mul_high_pair_s4 <= fpd_interp_mul_terms[2*PRODUCT_W+:PRODUCT_W] +
        fpd_interp_mul_terms[3*PRODUCT_W+:PRODUCT_W];
    fpd_interp_mul_sign_row_s4 <= fpd_interp_mul_sign_row_s3;
    fpd_interp_mul_sign_s4 <= fpd_interp_mul_sign_s3;
  end

  // sign row into the low pair, whose bits below it pass
  reg [PRODUCT_W-1:0] fpd_interp_mul_low_s5;
  reg [PRODUCT_W-1:0] fpd_interp_mul_high_s5;

  always @(posedge clk) begin
    fpd_interp_mul_low_s5[SIGN_SHIFT-1:0] <= fpd_interp_mul_low_pair_s4[SIGN_SHIFT-1:0];
    fpd_interp_mul_low_s5[PRODUCT_W-1:SIGN_SHIFT] <= fpd_interp_mul_low_pair_s4[PRODUCT_W-1:SIGN_SHIFT] +
        {{(PRODUCT_W - SIGN_SHIFT - A_W) {fpd_interp_mul_sign_row_s4[A_W-1]}}, fpd_interp_mul_sign_row_s4} +
        {{(PRODUCT_W - SIGN_SHIFT - 1) {1'b0}}, fpd_interp_mul_sign_s4};
    fpd_interp_mul_high_s5 <= fpd_interp_mul_high_pair_s4;
  end

  // final add, low half first
  reg [  HALF_W:0] fpd_interp_mul_sum_low_s6;
  reg [HALF_W-1:0] fpd_interp_mul_low_top_s6;
  reg [HALF_W-1:0] fpd_interp_mul_high_top_s6;
  reg [HALF_W-1:0] fpd_interp_mul_sum_high_s7;
  reg [HALF_W-1:0] fpd_interp_mul_sum_low_s7;

  always @(posedge clk) begin
    fpd_interp_mul_sum_low_s6 <= {1'b0, fpd_interp_mul_low_s5[HALF_W-1:0]} +
        {1'b0, fpd_interp_mul_high_s5[HALF_W-1:0]};
    fpd_interp_mul_low_top_s6 <= fpd_interp_mul_low_s5[PRODUCT_W-1:HALF_W];
    fpd_interp_mul_high_top_s6 <= fpd_interp_mul_high_s5[PRODUCT_W-1:HALF_W];
  end

  always @(posedge clk) begin
    fpd_interp_mul_sum_high_s7 <= fpd_interp_mul_low_top_s6 + fpd_interp_mul_high_top_s6 +
        {{(HALF_W - 1) {1'b0}}, fpd_interp_mul_sum_low_s6[HALF_W]};
    fpd_interp_mul_sum_low_s7 <= fpd_interp_mul_sum_low_s6[HALF_W-1:0];
  end

  assign fpd_interp_mul_product_s7 = {fpd_interp_mul_sum_high_s7, fpd_interp_mul_sum_low_s7};

endmodule
