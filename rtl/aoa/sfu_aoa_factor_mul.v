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
  localparam DIGITS = PIECE_W / 2;
  localparam TOP_W = VALUE_W - 3 * PIECE_W;
  localparam PRODUCT_W = VALUE_W + 8;
  localparam LOW_PAIR_W = 2 * PIECE_W + 8;
  localparam HIGH_PAIR_W = PRODUCT_W - 2 * PIECE_W;

  // The factor is copied and tripled a cycle ahead, so a piece's product is
  // only a sum of five selected rows. A new factor therefore reaches the
  // product a cycle later than a new value. Both users hold the factor for
  // the whole search and read their first product later than that.
  reg [7:0] aoa_factor_copy;
  reg [9:0] aoa_factor_triple;

  reg [PIECE_W+7:0] aoa_factor_piece0_s1;
  reg [PIECE_W+7:0] aoa_factor_piece1_s1;
  reg [PIECE_W+7:0] aoa_factor_piece2_s1;
  reg [TOP_W+7:0] aoa_factor_piece3_s1;
  reg [LOW_PAIR_W-1:0] aoa_factor_low_s2;
  reg [HIGH_PAIR_W-1:0] aoa_factor_high_s2;

  // piece times factor, two bits of the piece a row
  function [PIECE_W+7:0] piece_product;
    input [PIECE_W-1:0] piece;
    input [7:0] factor;
    input [9:0] triple;
    integer d;
    reg [9:0] row;
    begin
      piece_product = {(PIECE_W + 8) {1'b0}};
      for (d = 0; d < DIGITS; d = d + 1) begin
        case (piece[2*d+:2])
          2'd0: row = 10'd0;
          2'd1: row = {2'b00, factor};
          2'd2: row = {1'b0, factor, 1'b0};
          default: row = triple;
        endcase
        piece_product = piece_product + ({{(PIECE_W - 2) {1'b0}}, row} << (2 * d));
      end
    end
  endfunction

  wire [PIECE_W-1:0] aoa_factor_top = {
    {(PIECE_W - TOP_W) {1'b0}}, aoa_factor_value[VALUE_W-1:3*PIECE_W]
  };
  // the top piece is narrower, so its product's top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PIECE_W+7:0] aoa_factor_top_product = piece_product(
      aoa_factor_top, aoa_factor_copy, aoa_factor_triple
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    aoa_factor_copy <= aoa_factor;
    aoa_factor_triple <= {2'b00, aoa_factor} + {1'b0, aoa_factor, 1'b0};

    aoa_factor_piece0_s1 <= piece_product(
        aoa_factor_value[PIECE_W-1:0], aoa_factor_copy, aoa_factor_triple
    );
    aoa_factor_piece1_s1 <= piece_product(
        aoa_factor_value[2*PIECE_W-1:PIECE_W], aoa_factor_copy, aoa_factor_triple
    );
    aoa_factor_piece2_s1 <= piece_product(
        aoa_factor_value[3*PIECE_W-1:2*PIECE_W], aoa_factor_copy, aoa_factor_triple
    );
    aoa_factor_piece3_s1 <= aoa_factor_top_product[TOP_W+7:0];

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
