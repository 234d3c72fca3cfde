// Signed multiplier over four stages. The rows of the product are summed
// in carry-save form, a third of them in each of the first three stages, and
// stage 4 adds sum and carry. The row of the sign bit of acq_mul_b is
// subtracted, its +1 entering as the carry in.

module sfu_acq_mul #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input wire clk,
    input wire signed [A_W-1:0] acq_mul_a,
    input wire signed [B_W-1:0] acq_mul_b,
    output wire signed [A_W+B_W-1:0] acq_mul_product
);

  localparam PRODUCT_W = A_W + B_W;
  localparam FIRST_ROWS = B_W / 3;
  localparam SECOND_ROWS = (2 * B_W) / 3;

  // row of bit j of b, a sign-extended and shifted by j, negated for the sign bit
  function [PRODUCT_W-1:0] row;
    input [A_W-1:0] a;
    input b_bit;
    input integer j;
    reg [PRODUCT_W-1:0] extended;
    begin
      extended = {{B_W{a[A_W-1]}}, a};
      row = b_bit ? (extended << j) : {PRODUCT_W{1'b0}};
      if (j == B_W - 1) begin
        row = ~row;
      end
    end
  endfunction

  // rows first to last - 1 added to a sum and carry pair
  function [2*PRODUCT_W-1:0] add_rows;
    input [PRODUCT_W-1:0] sum_in;
    input [PRODUCT_W-1:0] carry_in;
    input [A_W-1:0] a;
    input [B_W-1:0] b;
    input integer first;
    input integer last;
    reg [PRODUCT_W-1:0] sum;
    reg [PRODUCT_W-1:0] carry;
    reg [PRODUCT_W-1:0] next_row;
    reg [PRODUCT_W-1:0] partial;
    integer j;
    begin
      sum   = sum_in;
      carry = carry_in;
      for (j = first; j < last; j = j + 1) begin
        next_row = row(a, b[j], j);
        partial = sum ^ carry ^ next_row;
        carry = ((sum & carry) | (sum & next_row) | (carry & next_row)) << 1;
        sum = partial;
      end
      add_rows = {carry, sum};
    end
  endfunction

  // stage 1
  reg [PRODUCT_W-1:0] acq_sum_s1;
  reg [PRODUCT_W-1:0] acq_carry_s1;
  reg [A_W-1:0] acq_a_s1;
  reg [B_W-1:0] acq_b_s1;

  always @(posedge clk) begin
    {acq_carry_s1, acq_sum_s1} <= add_rows(
        {PRODUCT_W{1'b0}}, {PRODUCT_W{1'b0}}, acq_mul_a, acq_mul_b, 0, FIRST_ROWS
    );
    acq_a_s1 <= acq_mul_a;
    acq_b_s1 <= acq_mul_b;
  end

  // stage 2
  reg [PRODUCT_W-1:0] acq_sum_s2;
  reg [PRODUCT_W-1:0] acq_carry_s2;
  reg [A_W-1:0] acq_a_s2;
  reg [B_W-1:0] acq_b_s2;

  always @(posedge clk) begin
    {acq_carry_s2, acq_sum_s2} <= add_rows(
        acq_sum_s1, acq_carry_s1, acq_a_s1, acq_b_s1, FIRST_ROWS, SECOND_ROWS
    );
    acq_a_s2 <= acq_a_s1;
    acq_b_s2 <= acq_b_s1;
  end

  // stage 3
  reg [PRODUCT_W-1:0] acq_sum_s3;
  reg [PRODUCT_W-1:0] acq_carry_s3;

  always @(posedge clk) begin
    {acq_carry_s3, acq_sum_s3} <=
        add_rows(acq_sum_s2, acq_carry_s2, acq_a_s2, acq_b_s2, SECOND_ROWS, B_W);
  end

  // stage 4
  wire [PRODUCT_W-1:0] acq_product;
  reg  [PRODUCT_W-1:0] acq_product_s4;

  sfu_acq_add #(
      .WIDTH(PRODUCT_W)
  ) u_add (
      .acq_add_a(acq_sum_s3),
      .acq_add_b(acq_carry_s3),
      .acq_add_carry(1'b1),
      .acq_add_sum(acq_product)
  );

  always @(posedge clk) begin
    acq_product_s4 <= acq_product;
  end

  assign acq_mul_product = acq_product_s4;

endmodule
