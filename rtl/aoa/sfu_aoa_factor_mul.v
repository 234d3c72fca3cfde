// Eight-bit factor times a value of up to 40 bits, in three stages
// The value is cut into four 10-bit pieces, whose products are registered,
// then summed in pairs and the pairs joined, with no add wider than 27 bits.

module sfu_aoa_factor_mul #(
    parameter VALUE_W = 39
) (
    input wire clk,
    input wire [7:0] aoa_factor,
    input wire [VALUE_W-1:0] aoa_factor_value,
    output reg [VALUE_W+7:0] aoa_factor_product
);

  localparam PIECE_W = 10;
  localparam TOP_W = VALUE_W - 3 * PIECE_W;
  localparam PRODUCT_W = VALUE_W + 8;
  localparam LOW_PAIR_W = 2 * PIECE_W + 8;
  localparam HIGH_PAIR_W = PRODUCT_W - 2 * PIECE_W;

  reg [PIECE_W+7:0] aoa_factor_piece0_s1;
  reg [PIECE_W+7:0] aoa_factor_piece1_s1;
  reg [PIECE_W+7:0] aoa_factor_piece2_s1;
  reg [TOP_W+7:0] aoa_factor_piece3_s1;
  reg [LOW_PAIR_W-1:0] aoa_factor_low_s2;
  reg [HIGH_PAIR_W-1:0] aoa_factor_high_s2;

  always @(posedge clk) begin
    aoa_factor_piece0_s1 <= aoa_factor * aoa_factor_value[PIECE_W-1:0];
    aoa_factor_piece1_s1 <= aoa_factor * aoa_factor_value[2*PIECE_W-1:PIECE_W];
    aoa_factor_piece2_s1 <= aoa_factor * aoa_factor_value[3*PIECE_W-1:2*PIECE_W];
    aoa_factor_piece3_s1 <= aoa_factor * aoa_factor_value[VALUE_W-1:3*PIECE_W];

    // pairs, each add as wide as one piece's product
    aoa_factor_low_s2 <= {
      aoa_factor_piece1_s1 + {{PIECE_W{1'b0}}, aoa_factor_piece0_s1[PIECE_W+7:PIECE_W]},
      aoa_factor_piece0_s1[PIECE_W-1:0]
    };
    aoa_factor_high_s2 <= {
      aoa_factor_piece3_s1 + {{TOP_W{1'b0}}, aoa_factor_piece2_s1[PIECE_W+7:PIECE_W]},
      aoa_factor_piece2_s1[PIECE_W-1:0]
    };

    aoa_factor_product <= {
      aoa_factor_high_s2 + {{(HIGH_PAIR_W - 8) {1'b0}}, aoa_factor_low_s2[LOW_PAIR_W-1:2*PIECE_W]},
      aoa_factor_low_s2[2*PIECE_W-1:0]
    };
  end

endmodule
