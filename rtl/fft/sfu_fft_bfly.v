// Radix-2 butterfly with a pipelined complex multiplier.
// We rotate the upper input by the twiddle, form a + w*b and a - w*b, and
// halve with rounding when the pass asks for it. In the spectrum multiply
// pass the adder is bypassed and both outputs carry the halved product.

module sfu_fft_bfly (
    clk,
    rst_n,
    fft_a_s2,
    fft_b_s2,
    fft_tw_re_s2,
    fft_tw_im_s2,
    fft_tw_re_neg_s2,
    fft_tw_im_neg_s2,
    fft_halve_s2,
    fft_mult_s2,
    fft_lo_s9,
    fft_hi_s9,
    fft_sat_s9
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  input wire [FFT_WORD_W-1:0] fft_a_s2;
  input wire [FFT_WORD_W-1:0] fft_b_s2;
  input wire [FFT_TW_W-1:0] fft_tw_re_s2;
  input wire [FFT_TW_W-1:0] fft_tw_im_s2;
  input wire [FFT_TW_W-1:0] fft_tw_re_neg_s2;
  input wire [FFT_TW_W-1:0] fft_tw_im_neg_s2;
  input wire fft_halve_s2;
  input wire fft_mult_s2;

  output reg [FFT_WORD_W-1:0] fft_lo_s9;
  output reg [FFT_WORD_W-1:0] fft_hi_s9;
  output reg fft_sat_s9;

  localparam LOW_W = FFT_MUL_SPLIT + 1;
  localparam PART_LOW_W = LOW_W + FFT_TW_W;
  localparam SUM_W = PART_LOW_W + 1;
  localparam ROUND_W = FFT_TW_FRAC - FFT_MUL_SPLIT;
  localparam ADD_W = FFT_PROD_W + 1;
  localparam TW_SPLIT = FFT_TW_W / 2;
  localparam TW_HIGH_W = FFT_TW_W - TW_SPLIT;
  localparam TW_LOW_W = TW_SPLIT + 1;
  localparam HIGH_TOP_W = FFT_MUL_HIGH_W + TW_HIGH_W + 1;
  localparam HIGH_BOTTOM_W = FFT_MUL_HIGH_W + TW_LOW_W + 1;
  localparam LOW_TOP_W = LOW_W + TW_HIGH_W + 1;
  localparam LOW_BOTTOM_W = FFT_MUL_SPLIT + TW_SPLIT + 2;
  localparam TW_BOTTOM_W = TW_SPLIT / 2;
  localparam TW_UPPER_W = TW_HIGH_W / 2;
  localparam TW_TOP_W = TW_HIGH_W - TW_UPPER_W;
  localparam TW_MIDDLE_W = TW_SPLIT - TW_BOTTOM_W;
  localparam SPLIT_LOW_W = SUM_W / 2;
  localparam SPLIT_HIGH_W = SUM_W - SPLIT_LOW_W;
  localparam SELECT_W = SPLIT_LOW_W + 1 + 2 * SPLIT_HIGH_W;
  localparam [SPLIT_HIGH_W-1:0] HIGH_ONE = 1;
  localparam [SUM_W-1:0] PROD_ROUND = 1 << (ROUND_W - 1);
  localparam signed [ADD_W-1:0] ZERO = 0;
  localparam signed [ADD_W-1:0] OUT_MAX = (1 <<< (CIR_W - 1)) - 1;
  localparam signed [ADD_W-1:0] OUT_MIN = -(1 <<< (CIR_W - 1));

  // operand split
  wire signed [CIR_W-1:0] fft_a_re_s2 = fft_a_s2[CIR_W-1:0];
  wire signed [CIR_W-1:0] fft_a_im_s2 = fft_a_s2[FFT_WORD_W-1:CIR_W];
  wire signed [FFT_MUL_HIGH_W-1:0] fft_b_re_high_s2 = fft_b_s2[CIR_W-1:FFT_MUL_SPLIT];
  wire signed [FFT_MUL_HIGH_W-1:0] fft_b_im_high_s2 = fft_b_s2[FFT_WORD_W-1:CIR_W+FFT_MUL_SPLIT];
  wire signed [LOW_W-1:0] fft_b_re_low_s2 = {1'b0, fft_b_s2[FFT_MUL_SPLIT-1:0]};
  wire signed [LOW_W-1:0] fft_b_im_low_s2 = {1'b0, fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W]};
  wire signed [TW_HIGH_W-1:0] fft_w_re_high_s2 = fft_tw_re_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] fft_w_im_high_s2 = fft_tw_im_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] fft_w_re_low_s2 = {1'b0, fft_tw_re_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] fft_w_im_low_s2 = {1'b0, fft_tw_im_s2[TW_SPLIT-1:0]};
  wire signed [TW_HIGH_W-1:0] fft_w_re_neg_high_s2 = fft_tw_re_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] fft_w_im_neg_high_s2 = fft_tw_im_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] fft_w_re_neg_low_s2 = {1'b0, fft_tw_re_neg_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] fft_w_im_neg_low_s2 = {1'b0, fft_tw_im_neg_s2[TW_SPLIT-1:0]};

  // two-chunk adder
  // split_add adds the low chunk, and the high chunk for both carry-ins.
  // split_pick takes the high chunk by the low carry a stage later, so no
  // carry runs through more than one chunk in a cycle.
  function [SELECT_W-1:0] split_add;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input carry_in;
    reg [SPLIT_LOW_W:0] low;
    reg [SPLIT_HIGH_W-1:0] high_zero;
    reg [SPLIT_HIGH_W-1:0] high_one;
    begin
      low = {1'b0, x[SPLIT_LOW_W-1:0]} + {1'b0, y[SPLIT_LOW_W-1:0]} + {{SPLIT_LOW_W{1'b0}}, carry_in};
      high_zero = x[SUM_W-1:SPLIT_LOW_W] + y[SUM_W-1:SPLIT_LOW_W];
      high_one = x[SUM_W-1:SPLIT_LOW_W] + y[SUM_W-1:SPLIT_LOW_W] + HIGH_ONE;
      split_add = {high_one, high_zero, low};
    end
  endfunction

  function [SUM_W-1:0] split_pick;
    input [SELECT_W-1:0] parts;
    begin
      split_pick[SPLIT_LOW_W-1:0] = parts[SPLIT_LOW_W-1:0];
      split_pick[SUM_W-1:SPLIT_LOW_W] = parts[SPLIT_LOW_W] ?
          parts[SPLIT_LOW_W+1+SPLIT_HIGH_W+:SPLIT_HIGH_W] : parts[SPLIT_LOW_W+1+:SPLIT_HIGH_W];
    end
  endfunction

  // three-to-two compression
  function [SUM_W-1:0] compress_sum;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    begin
      compress_sum = x ^ y ^ z;
    end
  endfunction

  function [SUM_W-1:0] compress_carry;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    begin
      compress_carry = ((x & y) | (x & z) | (y & z)) << 1;
    end
  endfunction

  // multiplier operands
  // Every product takes its own pair of operand registers, because shared
  // operand registers left the products too little of the cycle. The
  // attribute keeps synthesis from merging the copies.
  reg signed [FFT_MUL_HIGH_W-1:0] fft_rr_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ii_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ri_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ir_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_rr_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ii_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ri_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] fft_ir_high_bottom_b_s3;
  reg signed [LOW_W-1:0] fft_rr_low_top_b_s3;
  reg signed [LOW_W-1:0] fft_ii_low_top_b_s3;
  reg signed [LOW_W-1:0] fft_ri_low_top_b_s3;
  reg signed [LOW_W-1:0] fft_ir_low_top_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_rr_low_upper_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ii_low_upper_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ri_low_upper_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ir_low_upper_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_rr_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ii_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ri_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ir_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_rr_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ii_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ri_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] fft_ir_low_bottom_b_s3;
  reg signed [TW_HIGH_W-1:0] fft_rr_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] fft_ii_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] fft_ri_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] fft_ir_high_top_w_s3;
  reg signed [TW_LOW_W-1:0] fft_rr_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] fft_ii_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] fft_ri_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] fft_ir_high_bottom_w_s3;
  reg signed [TW_TOP_W-1:0] fft_rr_low_top_w_s3;
  reg signed [TW_TOP_W-1:0] fft_ii_low_top_w_s3;
  reg signed [TW_TOP_W-1:0] fft_ri_low_top_w_s3;
  reg signed [TW_TOP_W-1:0] fft_ir_low_top_w_s3;
  reg [TW_UPPER_W-1:0] fft_rr_low_upper_w_s3;
  reg [TW_UPPER_W-1:0] fft_ii_low_upper_w_s3;
  reg [TW_UPPER_W-1:0] fft_ri_low_upper_w_s3;
  reg [TW_UPPER_W-1:0] fft_ir_low_upper_w_s3;
  reg [TW_MIDDLE_W-1:0] fft_rr_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] fft_ii_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] fft_ri_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] fft_ir_low_middle_w_s3;
  reg [TW_BOTTOM_W-1:0] fft_rr_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] fft_ii_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] fft_ri_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] fft_ir_low_bottom_w_s3;

  (* keep *)
  always @(posedge clk) begin
    fft_rr_high_top_b_s3 <= fft_b_re_high_s2;
    fft_ii_high_top_b_s3 <= fft_b_im_high_s2;
    fft_ri_high_top_b_s3 <= fft_b_re_high_s2;
    fft_ir_high_top_b_s3 <= fft_b_im_high_s2;
    fft_rr_high_bottom_b_s3 <= fft_b_re_high_s2;
    fft_ii_high_bottom_b_s3 <= fft_b_im_high_s2;
    fft_ri_high_bottom_b_s3 <= fft_b_re_high_s2;
    fft_ir_high_bottom_b_s3 <= fft_b_im_high_s2;
    fft_rr_low_top_b_s3 <= fft_b_re_low_s2;
    fft_ii_low_top_b_s3 <= fft_b_im_low_s2;
    fft_ri_low_top_b_s3 <= fft_b_re_low_s2;
    fft_ir_low_top_b_s3 <= fft_b_im_low_s2;
    fft_rr_low_upper_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ii_low_upper_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    fft_ri_low_upper_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ir_low_upper_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    fft_rr_low_middle_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ii_low_middle_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    fft_ri_low_middle_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ir_low_middle_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    fft_rr_low_bottom_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ii_low_bottom_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    fft_ri_low_bottom_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    fft_ir_low_bottom_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];

    fft_rr_high_top_w_s3 <= fft_w_re_high_s2;
    fft_ii_high_top_w_s3 <= fft_w_im_neg_high_s2;
    fft_ri_high_top_w_s3 <= fft_w_im_high_s2;
    fft_ir_high_top_w_s3 <= fft_w_re_neg_high_s2;
    fft_rr_high_bottom_w_s3 <= fft_w_re_low_s2;
    fft_ii_high_bottom_w_s3 <= fft_w_im_neg_low_s2;
    fft_ri_high_bottom_w_s3 <= fft_w_im_low_s2;
    fft_ir_high_bottom_w_s3 <= fft_w_re_neg_low_s2;
    fft_rr_low_top_w_s3 <= fft_tw_re_s2[FFT_TW_W-1:FFT_TW_W-TW_TOP_W];
    fft_ii_low_top_w_s3 <= fft_tw_im_neg_s2[FFT_TW_W-1:FFT_TW_W-TW_TOP_W];
    fft_ri_low_top_w_s3 <= fft_tw_im_s2[FFT_TW_W-1:FFT_TW_W-TW_TOP_W];
    fft_ir_low_top_w_s3 <= fft_tw_re_neg_s2[FFT_TW_W-1:FFT_TW_W-TW_TOP_W];
    fft_rr_low_upper_w_s3 <= fft_tw_re_s2[TW_SPLIT+TW_UPPER_W-1:TW_SPLIT];
    fft_ii_low_upper_w_s3 <= fft_tw_im_neg_s2[TW_SPLIT+TW_UPPER_W-1:TW_SPLIT];
    fft_ri_low_upper_w_s3 <= fft_tw_im_s2[TW_SPLIT+TW_UPPER_W-1:TW_SPLIT];
    fft_ir_low_upper_w_s3 <= fft_tw_re_neg_s2[TW_SPLIT+TW_UPPER_W-1:TW_SPLIT];
    fft_rr_low_middle_w_s3 <= fft_tw_re_s2[TW_SPLIT-1:TW_BOTTOM_W];
    fft_ii_low_middle_w_s3 <= fft_tw_im_neg_s2[TW_SPLIT-1:TW_BOTTOM_W];
    fft_ri_low_middle_w_s3 <= fft_tw_im_s2[TW_SPLIT-1:TW_BOTTOM_W];
    fft_ir_low_middle_w_s3 <= fft_tw_re_neg_s2[TW_SPLIT-1:TW_BOTTOM_W];
    fft_rr_low_bottom_w_s3 <= fft_tw_re_s2[TW_BOTTOM_W-1:0];
    fft_ii_low_bottom_w_s3 <= fft_tw_im_neg_s2[TW_BOTTOM_W-1:0];
    fft_ri_low_bottom_w_s3 <= fft_tw_im_s2[TW_BOTTOM_W-1:0];
    fft_ir_low_bottom_w_s3 <= fft_tw_re_neg_s2[TW_BOTTOM_W-1:0];
  end

  // quarter products
  // Both operands are split, because a product with the whole twiddle missed
  // the clock at the slow corner. The low data half meets the twiddle in four
  // parts (top, upper, middle and bottom), because its products with the two
  // twiddle halves were still the slowest. The ii and ir products hold
  // -b_im*w_im and -b_im*w_re.
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] fft_rr_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] fft_ii_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] fft_ri_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] fft_ir_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] fft_rr_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] fft_ii_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] fft_ri_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] fft_ir_high_bottom_s4;
  reg signed [LOW_W+TW_TOP_W-1:0] fft_rr_low_top_s4;
  reg signed [LOW_W+TW_TOP_W-1:0] fft_ii_low_top_s4;
  reg signed [LOW_W+TW_TOP_W-1:0] fft_ri_low_top_s4;
  reg signed [LOW_W+TW_TOP_W-1:0] fft_ir_low_top_s4;
  reg [FFT_MUL_SPLIT+TW_UPPER_W-1:0] fft_rr_low_upper_s4;
  reg [FFT_MUL_SPLIT+TW_UPPER_W-1:0] fft_ii_low_upper_s4;
  reg [FFT_MUL_SPLIT+TW_UPPER_W-1:0] fft_ri_low_upper_s4;
  reg [FFT_MUL_SPLIT+TW_UPPER_W-1:0] fft_ir_low_upper_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] fft_rr_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] fft_ii_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] fft_ri_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] fft_ir_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] fft_rr_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] fft_ii_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] fft_ri_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] fft_ir_low_bottom_s4;

  always @(posedge clk) begin
    fft_rr_high_top_s4 <= fft_rr_high_top_b_s3 * fft_rr_high_top_w_s3;
    fft_ii_high_top_s4 <= fft_ii_high_top_b_s3 * fft_ii_high_top_w_s3;
    fft_ri_high_top_s4 <= fft_ri_high_top_b_s3 * fft_ri_high_top_w_s3;
    fft_ir_high_top_s4 <= fft_ir_high_top_b_s3 * fft_ir_high_top_w_s3;
    fft_rr_high_bottom_s4 <= fft_rr_high_bottom_b_s3 * fft_rr_high_bottom_w_s3;
    fft_ii_high_bottom_s4 <= fft_ii_high_bottom_b_s3 * fft_ii_high_bottom_w_s3;
    fft_ri_high_bottom_s4 <= fft_ri_high_bottom_b_s3 * fft_ri_high_bottom_w_s3;
    fft_ir_high_bottom_s4 <= fft_ir_high_bottom_b_s3 * fft_ir_high_bottom_w_s3;
    fft_rr_low_top_s4 <= fft_rr_low_top_b_s3 * fft_rr_low_top_w_s3;
    fft_ii_low_top_s4 <= fft_ii_low_top_b_s3 * fft_ii_low_top_w_s3;
    fft_ri_low_top_s4 <= fft_ri_low_top_b_s3 * fft_ri_low_top_w_s3;
    fft_ir_low_top_s4 <= fft_ir_low_top_b_s3 * fft_ir_low_top_w_s3;
    fft_rr_low_upper_s4 <= fft_rr_low_upper_b_s3 * fft_rr_low_upper_w_s3;
    fft_ii_low_upper_s4 <= fft_ii_low_upper_b_s3 * fft_ii_low_upper_w_s3;
    fft_ri_low_upper_s4 <= fft_ri_low_upper_b_s3 * fft_ri_low_upper_w_s3;
    fft_ir_low_upper_s4 <= fft_ir_low_upper_b_s3 * fft_ir_low_upper_w_s3;
    fft_rr_low_middle_s4 <= fft_rr_low_middle_b_s3 * fft_rr_low_middle_w_s3;
    fft_ii_low_middle_s4 <= fft_ii_low_middle_b_s3 * fft_ii_low_middle_w_s3;
    fft_ri_low_middle_s4 <= fft_ri_low_middle_b_s3 * fft_ri_low_middle_w_s3;
    fft_ir_low_middle_s4 <= fft_ir_low_middle_b_s3 * fft_ir_low_middle_w_s3;
    fft_rr_low_bottom_s4 <= fft_rr_low_bottom_b_s3 * fft_rr_low_bottom_w_s3;
    fft_ii_low_bottom_s4 <= fft_ii_low_bottom_b_s3 * fft_ii_low_bottom_w_s3;
    fft_ri_low_bottom_s4 <= fft_ri_low_bottom_b_s3 * fft_ri_low_bottom_w_s3;
    fft_ir_low_bottom_s4 <= fft_ir_low_bottom_b_s3 * fft_ir_low_bottom_w_s3;
  end


  // sums per twiddle half
  // The products with an unsigned twiddle part of the low data half widen by
  // a zero.
  reg signed [HIGH_TOP_W-1:0] fft_re_high_top_s5;
  reg signed [HIGH_TOP_W-1:0] fft_im_high_top_s5;
  reg signed [HIGH_BOTTOM_W-1:0] fft_re_high_bottom_s5;
  reg signed [HIGH_BOTTOM_W-1:0] fft_im_high_bottom_s5;
  reg signed [LOW_TOP_W-1:0] fft_re_low_top_s5;
  reg signed [LOW_TOP_W-1:0] fft_im_low_top_s5;
  reg signed [LOW_BOTTOM_W-1:0] fft_re_low_bottom_s5;
  reg signed [LOW_BOTTOM_W-1:0] fft_im_low_bottom_s5;

  // verilator lint_off WIDTHEXPAND
  always @(posedge clk) begin
    fft_re_high_top_s5 <= fft_rr_high_top_s4 + fft_ii_high_top_s4;
    fft_im_high_top_s5 <= fft_ri_high_top_s4 - fft_ir_high_top_s4;
    fft_re_high_bottom_s5 <= fft_rr_high_bottom_s4 + fft_ii_high_bottom_s4;
    fft_im_high_bottom_s5 <= fft_ri_high_bottom_s4 - fft_ir_high_bottom_s4;
    fft_re_low_top_s5 <= (fft_rr_low_top_s4 <<< TW_UPPER_W) + $signed(
        {1'b0, fft_rr_low_upper_s4}
    ) + (fft_ii_low_top_s4 <<< TW_UPPER_W) + $signed(
        {1'b0, fft_ii_low_upper_s4}
    );
    fft_im_low_top_s5 <= (fft_ri_low_top_s4 <<< TW_UPPER_W) + $signed(
        {1'b0, fft_ri_low_upper_s4}
    ) - (fft_ir_low_top_s4 <<< TW_UPPER_W) - $signed(
        {1'b0, fft_ir_low_upper_s4}
    );
    fft_re_low_bottom_s5 <= (fft_rr_low_middle_s4 << TW_BOTTOM_W) + fft_rr_low_bottom_s4 +
        (fft_ii_low_middle_s4 << TW_BOTTOM_W) + fft_ii_low_bottom_s4;
    fft_im_low_bottom_s5 <= (fft_ri_low_middle_s4 << TW_BOTTOM_W) + fft_ri_low_bottom_s4 -
        (fft_ir_low_middle_s4 << TW_BOTTOM_W) - fft_ir_low_bottom_s4;
  end

  // partial sums of the data halves
  reg signed [SUM_W-1:0] fft_re_high_s6;
  reg signed [SUM_W-1:0] fft_im_high_s6;
  reg signed [SUM_W-1:0] fft_re_low_s6;
  reg signed [SUM_W-1:0] fft_im_low_s6;

  always @(posedge clk) begin
    fft_re_high_s6 <= (fft_re_high_top_s5 <<< TW_SPLIT) + fft_re_high_bottom_s5;
    fft_im_high_s6 <= (fft_im_high_top_s5 <<< TW_SPLIT) + fft_im_high_bottom_s5;
    fft_re_low_s6  <= (fft_re_low_top_s5 <<< TW_SPLIT) + fft_re_low_bottom_s5;
    fft_im_low_s6  <= (fft_im_low_top_s5 <<< TW_SPLIT) + fft_im_low_bottom_s5;
  end
  // verilator lint_on WIDTHEXPAND

  // The low sum only contributes its carries above the split, so we add its
  // upper bits to the high sum and round once at the twiddle's binary point.
  // The three terms are compressed to two and added in chunks, because a
  // whole add missed the clock.
  wire [SUM_W-1:0] fft_re_low_shift_s6 = fft_re_low_s6 >>> FFT_MUL_SPLIT;
  wire [SUM_W-1:0] fft_im_low_shift_s6 = fft_im_low_s6 >>> FFT_MUL_SPLIT;
  wire [SUM_W-1:0] fft_re_sum_s6 = compress_sum(fft_re_high_s6, fft_re_low_shift_s6, PROD_ROUND);
  wire [SUM_W-1:0] fft_im_sum_s6 = compress_sum(fft_im_high_s6, fft_im_low_shift_s6, PROD_ROUND);
  wire [SUM_W-1:0] fft_re_carry_s6 = compress_carry(
      fft_re_high_s6, fft_re_low_shift_s6, PROD_ROUND
  );
  wire [SUM_W-1:0] fft_im_carry_s6 = compress_carry(
      fft_im_high_s6, fft_im_low_shift_s6, PROD_ROUND
  );

  reg [SELECT_W-1:0] fft_p_re_s7;
  reg [SELECT_W-1:0] fft_p_im_s7;

  always @(posedge clk) begin
    fft_p_re_s7 <= split_add(fft_re_sum_s6, fft_re_carry_s6, 1'b0);
    fft_p_im_s7 <= split_add(fft_im_sum_s6, fft_im_carry_s6, 1'b0);
  end

  // upper operand and control alongside the multiplier
  reg signed [CIR_W-1:0] fft_a_re_s3;
  reg signed [CIR_W-1:0] fft_a_im_s3;
  reg signed [CIR_W-1:0] fft_a_re_s4;
  reg signed [CIR_W-1:0] fft_a_im_s4;
  reg signed [CIR_W-1:0] fft_a_re_s5;
  reg signed [CIR_W-1:0] fft_a_im_s5;
  reg signed [CIR_W-1:0] fft_a_re_s6;
  reg signed [CIR_W-1:0] fft_a_im_s6;

  always @(posedge clk) begin
    fft_a_re_s3 <= fft_a_re_s2;
    fft_a_im_s3 <= fft_a_im_s2;
    fft_a_re_s4 <= fft_a_re_s3;
    fft_a_im_s4 <= fft_a_im_s3;
    fft_a_re_s5 <= fft_a_re_s4;
    fft_a_im_s5 <= fft_a_im_s4;
    fft_a_re_s6 <= fft_a_re_s5;
    fft_a_im_s6 <= fft_a_im_s5;
  end

  reg fft_halve_s3;
  reg fft_halve_s4;
  reg fft_halve_s5;
  reg fft_halve_s6;
  reg fft_halve_s7;
  reg fft_halve_s8;
  reg fft_mult_s3;
  reg fft_mult_s4;
  reg fft_mult_s5;
  reg fft_mult_s6;
  reg fft_mult_s7;
  reg fft_mult_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_halve_s3 <= 1'b0;
      fft_halve_s4 <= 1'b0;
      fft_halve_s5 <= 1'b0;
      fft_halve_s6 <= 1'b0;
      fft_halve_s7 <= 1'b0;
      fft_halve_s8 <= 1'b0;
      fft_mult_s3  <= 1'b0;
      fft_mult_s4  <= 1'b0;
      fft_mult_s5  <= 1'b0;
      fft_mult_s6  <= 1'b0;
      fft_mult_s7  <= 1'b0;
      fft_mult_s8  <= 1'b0;
    end else begin
      fft_halve_s3 <= fft_halve_s2;
      fft_halve_s4 <= fft_halve_s3;
      fft_halve_s5 <= fft_halve_s4;
      fft_halve_s6 <= fft_halve_s5;
      fft_halve_s7 <= fft_halve_s6;
      fft_halve_s8 <= fft_halve_s7;
      fft_mult_s3  <= fft_mult_s2;
      fft_mult_s4  <= fft_mult_s3;
      fft_mult_s5  <= fft_mult_s4;
      fft_mult_s6  <= fft_mult_s5;
      fft_mult_s7  <= fft_mult_s6;
      fft_mult_s8  <= fft_mult_s7;
    end
  end

  // The rounding bit joins the upper operand a cycle early, so that the
  // add stage adds two words only.
  wire signed [ADD_W-1:0] fft_a_re_ext_s6 = fft_mult_s6 ? ZERO : {{(ADD_W - CIR_W) {fft_a_re_s6[CIR_W-1]}}, fft_a_re_s6};
  wire signed [ADD_W-1:0] fft_a_im_ext_s6 = fft_mult_s6 ? ZERO : {{(ADD_W - CIR_W) {fft_a_im_s6[CIR_W-1]}}, fft_a_im_s6};
  wire signed [ADD_W-1:0] fft_round_s6 = fft_halve_s6 ? 1 : 0;

  reg signed [ADD_W-1:0] fft_a_re_round_s7;
  reg signed [ADD_W-1:0] fft_a_im_round_s7;

  always @(posedge clk) begin
    fft_a_re_round_s7 <= fft_a_re_ext_s6 + fft_round_s6;
    fft_a_im_round_s7 <= fft_a_im_ext_s6 + fft_round_s6;
  end

  // add and subtract
  // The product keeps FFT_PROD_W bits above the rounding point.
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] fft_p_re_whole_s7 = split_pick(fft_p_re_s7);
  wire [SUM_W-1:0] fft_p_im_whole_s7 = split_pick(fft_p_im_s7);
  // verilator lint_on UNUSEDSIGNAL
  wire [SUM_W-1:0] fft_p_re_ext_s7 = {
    {(SUM_W - FFT_PROD_W) {fft_p_re_whole_s7[ROUND_W+FFT_PROD_W-1]}},
    fft_p_re_whole_s7[ROUND_W+:FFT_PROD_W]
  };
  wire [SUM_W-1:0] fft_p_im_ext_s7 = {
    {(SUM_W - FFT_PROD_W) {fft_p_im_whole_s7[ROUND_W+FFT_PROD_W-1]}},
    fft_p_im_whole_s7[ROUND_W+:FFT_PROD_W]
  };
  wire [SUM_W-1:0] fft_a_re_ext_s7 = {
    {(SUM_W - ADD_W) {fft_a_re_round_s7[ADD_W-1]}}, fft_a_re_round_s7
  };
  wire [SUM_W-1:0] fft_a_im_ext_s7 = {
    {(SUM_W - ADD_W) {fft_a_im_round_s7[ADD_W-1]}}, fft_a_im_round_s7
  };

  reg [SELECT_W-1:0] fft_sum_re_s8;
  reg [SELECT_W-1:0] fft_sum_im_s8;
  reg [SELECT_W-1:0] fft_diff_re_s8;
  reg [SELECT_W-1:0] fft_diff_im_s8;

  always @(posedge clk) begin
    fft_sum_re_s8  <= split_add(fft_a_re_ext_s7, fft_p_re_ext_s7, 1'b0);
    fft_sum_im_s8  <= split_add(fft_a_im_ext_s7, fft_p_im_ext_s7, 1'b0);
    fft_diff_re_s8 <= split_add(fft_a_re_ext_s7, ~fft_p_re_ext_s7, 1'b1);
    fft_diff_im_s8 <= split_add(fft_a_im_ext_s7, ~fft_p_im_ext_s7, 1'b1);
  end

  // halve
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] fft_sum_re_whole_s8 = split_pick(fft_sum_re_s8);
  wire [SUM_W-1:0] fft_sum_im_whole_s8 = split_pick(fft_sum_im_s8);
  wire [SUM_W-1:0] fft_diff_re_whole_s8 = split_pick(fft_diff_re_s8);
  wire [SUM_W-1:0] fft_diff_im_whole_s8 = split_pick(fft_diff_im_s8);
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ADD_W-1:0] fft_sum_re_word_s8 = fft_sum_re_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] fft_sum_im_word_s8 = fft_sum_im_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] fft_diff_re_word_s8 = fft_diff_re_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] fft_diff_im_word_s8 = fft_diff_im_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] fft_lo_re_s8 = fft_halve_s8 ? (fft_sum_re_word_s8 >>> 1) : fft_sum_re_word_s8;
  wire signed [ADD_W-1:0] fft_lo_im_s8 = fft_halve_s8 ? (fft_sum_im_word_s8 >>> 1) : fft_sum_im_word_s8;
  wire signed [ADD_W-1:0] fft_hi_re_s8 = fft_mult_s8 ? fft_lo_re_s8 :
      fft_halve_s8 ? (fft_diff_re_word_s8 >>> 1) : fft_diff_re_word_s8;
  wire signed [ADD_W-1:0] fft_hi_im_s8 = fft_mult_s8 ? fft_lo_im_s8 :
      fft_halve_s8 ? (fft_diff_im_word_s8 >>> 1) : fft_diff_im_word_s8;

  // saturate
  function [CIR_W:0] clamp;
    input signed [ADD_W-1:0] value;
    begin
      if (value > OUT_MAX) clamp = {1'b1, OUT_MAX[CIR_W-1:0]};
      else if (value < OUT_MIN) clamp = {1'b1, OUT_MIN[CIR_W-1:0]};
      else clamp = {1'b0, value[CIR_W-1:0]};
    end
  endfunction

  wire [CIR_W:0] fft_lo_re_sat_s8 = clamp(fft_lo_re_s8);
  wire [CIR_W:0] fft_lo_im_sat_s8 = clamp(fft_lo_im_s8);
  wire [CIR_W:0] fft_hi_re_sat_s8 = clamp(fft_hi_re_s8);
  wire [CIR_W:0] fft_hi_im_sat_s8 = clamp(fft_hi_im_s8);

  always @(posedge clk) begin
    fft_lo_s9 <= {fft_lo_im_sat_s8[CIR_W-1:0], fft_lo_re_sat_s8[CIR_W-1:0]};
    fft_hi_s9 <= {fft_hi_im_sat_s8[CIR_W-1:0], fft_hi_re_sat_s8[CIR_W-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_sat_s9 <= 1'b0;
    else
      fft_sat_s9 <= fft_lo_re_sat_s8[CIR_W] | fft_lo_im_sat_s8[CIR_W] | fft_hi_re_sat_s8[CIR_W] |
          fft_hi_im_sat_s8[CIR_W];
  end

endmodule
