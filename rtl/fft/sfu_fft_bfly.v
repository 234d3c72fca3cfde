// Radix-2 butterfly with a pipelined complex multiplier.
// We rotate the upper input by the twiddle and then form a + w*b and a - w*b,
// halving with rounding when the pass asks for it. In the spectrum multiply
// pass the adder is bypassed and both outputs carry the halved product. The
// imaginary part of b meets the negated twiddle, so the partial sums only add.

module sfu_fft_bfly (
    input wire clk,
    input wire rst_n,

    input wire [47:0] fft_a_s2,
    input wire [47:0] fft_b_s2,
    input wire [17:0] fft_tw_re_s2,
    input wire [17:0] fft_tw_im_s2,
    input wire [17:0] fft_tw_re_neg_s2,
    input wire [17:0] fft_tw_im_neg_s2,
    input wire fft_halve_s2,
    input wire fft_mult_s2,

    output reg [47:0] fft_lo_s9,
    output reg [47:0] fft_hi_s9,
    output reg fft_sat_s9
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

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
  wire signed [CIR_W-1:0] a_re_s2 = fft_a_s2[CIR_W-1:0];
  wire signed [CIR_W-1:0] a_im_s2 = fft_a_s2[FFT_WORD_W-1:CIR_W];
  wire signed [FFT_MUL_HIGH_W-1:0] b_re_high_s2 = fft_b_s2[CIR_W-1:FFT_MUL_SPLIT];
  wire signed [FFT_MUL_HIGH_W-1:0] b_im_high_s2 = fft_b_s2[FFT_WORD_W-1:CIR_W+FFT_MUL_SPLIT];
  wire signed [LOW_W-1:0] b_re_low_s2 = {1'b0, fft_b_s2[FFT_MUL_SPLIT-1:0]};
  wire signed [LOW_W-1:0] b_im_low_s2 = {1'b0, fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W]};
  wire signed [TW_HIGH_W-1:0] w_re_high_s2 = fft_tw_re_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] w_im_high_s2 = fft_tw_im_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] w_re_low_s2 = {1'b0, fft_tw_re_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] w_im_low_s2 = {1'b0, fft_tw_im_s2[TW_SPLIT-1:0]};
  wire signed [TW_HIGH_W-1:0] nw_re_high_s2 = fft_tw_re_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] nw_im_high_s2 = fft_tw_im_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] nw_re_low_s2 = {1'b0, fft_tw_re_neg_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] nw_im_low_s2 = {1'b0, fft_tw_im_neg_s2[TW_SPLIT-1:0]};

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
  // Every quarter product takes its own pair of operand registers, because
  // shared operand registers left the products too little of the cycle. The
  // attribute keeps synthesis from merging the copies.
  reg signed [FFT_MUL_HIGH_W-1:0] rr_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ii_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ri_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ir_high_top_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] rr_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ii_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ri_high_bottom_b_s3;
  reg signed [FFT_MUL_HIGH_W-1:0] ir_high_bottom_b_s3;
  reg signed [LOW_W-1:0] rr_low_top_b_s3;
  reg signed [LOW_W-1:0] ii_low_top_b_s3;
  reg signed [LOW_W-1:0] ri_low_top_b_s3;
  reg signed [LOW_W-1:0] ir_low_top_b_s3;
  reg [FFT_MUL_SPLIT-1:0] rr_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ii_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ri_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ir_low_middle_b_s3;
  reg [FFT_MUL_SPLIT-1:0] rr_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ii_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ri_low_bottom_b_s3;
  reg [FFT_MUL_SPLIT-1:0] ir_low_bottom_b_s3;
  reg signed [TW_HIGH_W-1:0] rr_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ii_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ri_high_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ir_high_top_w_s3;
  reg signed [TW_LOW_W-1:0] rr_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] ii_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] ri_high_bottom_w_s3;
  reg signed [TW_LOW_W-1:0] ir_high_bottom_w_s3;
  reg signed [TW_HIGH_W-1:0] rr_low_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ii_low_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ri_low_top_w_s3;
  reg signed [TW_HIGH_W-1:0] ir_low_top_w_s3;
  reg [TW_MIDDLE_W-1:0] rr_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] ii_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] ri_low_middle_w_s3;
  reg [TW_MIDDLE_W-1:0] ir_low_middle_w_s3;
  reg [TW_BOTTOM_W-1:0] rr_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] ii_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] ri_low_bottom_w_s3;
  reg [TW_BOTTOM_W-1:0] ir_low_bottom_w_s3;

  (* keep *)
  always @(posedge clk) begin
    rr_high_top_b_s3 <= b_re_high_s2;
    ii_high_top_b_s3 <= b_im_high_s2;
    ri_high_top_b_s3 <= b_re_high_s2;
    ir_high_top_b_s3 <= b_im_high_s2;
    rr_high_bottom_b_s3 <= b_re_high_s2;
    ii_high_bottom_b_s3 <= b_im_high_s2;
    ri_high_bottom_b_s3 <= b_re_high_s2;
    ir_high_bottom_b_s3 <= b_im_high_s2;
    rr_low_top_b_s3 <= b_re_low_s2;
    ii_low_top_b_s3 <= b_im_low_s2;
    ri_low_top_b_s3 <= b_re_low_s2;
    ir_low_top_b_s3 <= b_im_low_s2;
    rr_low_middle_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    ii_low_middle_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    ri_low_middle_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    ir_low_middle_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    rr_low_bottom_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    ii_low_bottom_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];
    ri_low_bottom_b_s3 <= fft_b_s2[FFT_MUL_SPLIT-1:0];
    ir_low_bottom_b_s3 <= fft_b_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W];

    rr_high_top_w_s3 <= w_re_high_s2;
    ii_high_top_w_s3 <= nw_im_high_s2;
    ri_high_top_w_s3 <= w_im_high_s2;
    ir_high_top_w_s3 <= nw_re_high_s2;
    rr_high_bottom_w_s3 <= w_re_low_s2;
    ii_high_bottom_w_s3 <= nw_im_low_s2;
    ri_high_bottom_w_s3 <= w_im_low_s2;
    ir_high_bottom_w_s3 <= nw_re_low_s2;
    rr_low_top_w_s3 <= w_re_high_s2;
    ii_low_top_w_s3 <= nw_im_high_s2;
    ri_low_top_w_s3 <= w_im_high_s2;
    ir_low_top_w_s3 <= nw_re_high_s2;
    rr_low_middle_w_s3 <= fft_tw_re_s2[TW_SPLIT-1:TW_BOTTOM_W];
    ii_low_middle_w_s3 <= fft_tw_im_neg_s2[TW_SPLIT-1:TW_BOTTOM_W];
    ri_low_middle_w_s3 <= fft_tw_im_s2[TW_SPLIT-1:TW_BOTTOM_W];
    ir_low_middle_w_s3 <= fft_tw_re_neg_s2[TW_SPLIT-1:TW_BOTTOM_W];
    rr_low_bottom_w_s3 <= fft_tw_re_s2[TW_BOTTOM_W-1:0];
    ii_low_bottom_w_s3 <= fft_tw_im_neg_s2[TW_BOTTOM_W-1:0];
    ri_low_bottom_w_s3 <= fft_tw_im_s2[TW_BOTTOM_W-1:0];
    ir_low_bottom_w_s3 <= fft_tw_re_neg_s2[TW_BOTTOM_W-1:0];
  end

  // quarter products
  // Both operands are split, because a product with the whole twiddle missed
  // the clock at the slow corner. The low data half meets the low twiddle
  // half in two parts (middle and bottom), because that unsigned product was
  // still the slowest. The ii and ir products hold -b_im*w_im and -b_im*w_re.
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] rr_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ii_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ri_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ir_high_top_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] rr_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ii_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ri_high_bottom_s4;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ir_high_bottom_s4;
  reg signed [LOW_W+TW_HIGH_W-1:0] rr_low_top_s4;
  reg signed [LOW_W+TW_HIGH_W-1:0] ii_low_top_s4;
  reg signed [LOW_W+TW_HIGH_W-1:0] ri_low_top_s4;
  reg signed [LOW_W+TW_HIGH_W-1:0] ir_low_top_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] rr_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] ii_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] ri_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_MIDDLE_W-1:0] ir_low_middle_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] rr_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] ii_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] ri_low_bottom_s4;
  reg [FFT_MUL_SPLIT+TW_BOTTOM_W-1:0] ir_low_bottom_s4;

  always @(posedge clk) begin
    rr_high_top_s4 <= rr_high_top_b_s3 * rr_high_top_w_s3;
    ii_high_top_s4 <= ii_high_top_b_s3 * ii_high_top_w_s3;
    ri_high_top_s4 <= ri_high_top_b_s3 * ri_high_top_w_s3;
    ir_high_top_s4 <= ir_high_top_b_s3 * ir_high_top_w_s3;
    rr_high_bottom_s4 <= rr_high_bottom_b_s3 * rr_high_bottom_w_s3;
    ii_high_bottom_s4 <= ii_high_bottom_b_s3 * ii_high_bottom_w_s3;
    ri_high_bottom_s4 <= ri_high_bottom_b_s3 * ri_high_bottom_w_s3;
    ir_high_bottom_s4 <= ir_high_bottom_b_s3 * ir_high_bottom_w_s3;
    rr_low_top_s4 <= rr_low_top_b_s3 * rr_low_top_w_s3;
    ii_low_top_s4 <= ii_low_top_b_s3 * ii_low_top_w_s3;
    ri_low_top_s4 <= ri_low_top_b_s3 * ri_low_top_w_s3;
    ir_low_top_s4 <= ir_low_top_b_s3 * ir_low_top_w_s3;
    rr_low_middle_s4 <= rr_low_middle_b_s3 * rr_low_middle_w_s3;
    ii_low_middle_s4 <= ii_low_middle_b_s3 * ii_low_middle_w_s3;
    ri_low_middle_s4 <= ri_low_middle_b_s3 * ri_low_middle_w_s3;
    ir_low_middle_s4 <= ir_low_middle_b_s3 * ir_low_middle_w_s3;
    rr_low_bottom_s4 <= rr_low_bottom_b_s3 * rr_low_bottom_w_s3;
    ii_low_bottom_s4 <= ii_low_bottom_b_s3 * ii_low_bottom_w_s3;
    ri_low_bottom_s4 <= ri_low_bottom_b_s3 * ri_low_bottom_w_s3;
    ir_low_bottom_s4 <= ir_low_bottom_b_s3 * ir_low_bottom_w_s3;
  end


  // sums of the quarter products with equal weight
  // The products of the two low halves are unsigned, so they widen by a zero.
  reg signed [HIGH_TOP_W-1:0] re_high_top_s5;
  reg signed [HIGH_TOP_W-1:0] im_high_top_s5;
  reg signed [HIGH_BOTTOM_W-1:0] re_high_bottom_s5;
  reg signed [HIGH_BOTTOM_W-1:0] im_high_bottom_s5;
  reg signed [LOW_TOP_W-1:0] re_low_top_s5;
  reg signed [LOW_TOP_W-1:0] im_low_top_s5;
  reg signed [LOW_BOTTOM_W-1:0] re_low_bottom_s5;
  reg signed [LOW_BOTTOM_W-1:0] im_low_bottom_s5;

  // verilator lint_off WIDTHEXPAND
  always @(posedge clk) begin
    re_high_top_s5 <= rr_high_top_s4 + ii_high_top_s4;
    im_high_top_s5 <= ri_high_top_s4 - ir_high_top_s4;
    re_high_bottom_s5 <= rr_high_bottom_s4 + ii_high_bottom_s4;
    im_high_bottom_s5 <= ri_high_bottom_s4 - ir_high_bottom_s4;
    re_low_top_s5 <= rr_low_top_s4 + ii_low_top_s4;
    im_low_top_s5 <= ri_low_top_s4 - ir_low_top_s4;
    re_low_bottom_s5 <= (rr_low_middle_s4 << TW_BOTTOM_W) + rr_low_bottom_s4 +
        (ii_low_middle_s4 << TW_BOTTOM_W) + ii_low_bottom_s4;
    im_low_bottom_s5 <= (ri_low_middle_s4 << TW_BOTTOM_W) + ri_low_bottom_s4 -
        (ir_low_middle_s4 << TW_BOTTOM_W) - ir_low_bottom_s4;
  end

  // partial sums of the data halves
  reg signed [SUM_W-1:0] re_high_s6;
  reg signed [SUM_W-1:0] im_high_s6;
  reg signed [SUM_W-1:0] re_low_s6;
  reg signed [SUM_W-1:0] im_low_s6;

  always @(posedge clk) begin
    re_high_s6 <= (re_high_top_s5 <<< TW_SPLIT) + re_high_bottom_s5;
    im_high_s6 <= (im_high_top_s5 <<< TW_SPLIT) + im_high_bottom_s5;
    re_low_s6  <= (re_low_top_s5 <<< TW_SPLIT) + re_low_bottom_s5;
    im_low_s6  <= (im_low_top_s5 <<< TW_SPLIT) + im_low_bottom_s5;
  end
  // verilator lint_on WIDTHEXPAND

  // The low sum only contributes its carries above the split, so we add its
  // upper bits to the high sum and round once at the twiddle's binary point.
  // The three terms are compressed to two and added in chunks, because a
  // whole add missed the clock.
  wire [SUM_W-1:0] re_low_shift_s6 = re_low_s6 >>> FFT_MUL_SPLIT;
  wire [SUM_W-1:0] im_low_shift_s6 = im_low_s6 >>> FFT_MUL_SPLIT;

  reg [SELECT_W-1:0] p_re_s7;
  reg [SELECT_W-1:0] p_im_s7;

  always @(posedge clk) begin
    p_re_s7 <= split_add(compress_sum(re_high_s6, re_low_shift_s6, PROD_ROUND),
                         compress_carry(re_high_s6, re_low_shift_s6, PROD_ROUND), 1'b0);
    p_im_s7 <= split_add(compress_sum(im_high_s6, im_low_shift_s6, PROD_ROUND),
                         compress_carry(im_high_s6, im_low_shift_s6, PROD_ROUND), 1'b0);
  end

  // upper operand and control alongside the multiplier
  reg signed [CIR_W-1:0] a_re_s3;
  reg signed [CIR_W-1:0] a_im_s3;
  reg signed [CIR_W-1:0] a_re_s4;
  reg signed [CIR_W-1:0] a_im_s4;
  reg signed [CIR_W-1:0] a_re_s5;
  reg signed [CIR_W-1:0] a_im_s5;
  reg signed [CIR_W-1:0] a_re_s6;
  reg signed [CIR_W-1:0] a_im_s6;

  always @(posedge clk) begin
    a_re_s3 <= a_re_s2;
    a_im_s3 <= a_im_s2;
    a_re_s4 <= a_re_s3;
    a_im_s4 <= a_im_s3;
    a_re_s5 <= a_re_s4;
    a_im_s5 <= a_im_s4;
    a_re_s6 <= a_re_s5;
    a_im_s6 <= a_im_s5;
  end

  reg halve_s3;
  reg halve_s4;
  reg halve_s5;
  reg halve_s6;
  reg halve_s7;
  reg halve_s8;
  reg mult_s3;
  reg mult_s4;
  reg mult_s5;
  reg mult_s6;
  reg mult_s7;
  reg mult_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halve_s3 <= 1'b0;
      halve_s4 <= 1'b0;
      halve_s5 <= 1'b0;
      halve_s6 <= 1'b0;
      halve_s7 <= 1'b0;
      halve_s8 <= 1'b0;
      mult_s3  <= 1'b0;
      mult_s4  <= 1'b0;
      mult_s5  <= 1'b0;
      mult_s6  <= 1'b0;
      mult_s7  <= 1'b0;
      mult_s8  <= 1'b0;
    end else begin
      halve_s3 <= fft_halve_s2;
      halve_s4 <= halve_s3;
      halve_s5 <= halve_s4;
      halve_s6 <= halve_s5;
      halve_s7 <= halve_s6;
      halve_s8 <= halve_s7;
      mult_s3  <= fft_mult_s2;
      mult_s4  <= mult_s3;
      mult_s5  <= mult_s4;
      mult_s6  <= mult_s5;
      mult_s7  <= mult_s6;
      mult_s8  <= mult_s7;
    end
  end

  // The rounding bit joins the upper operand a cycle early, so that the
  // add stage adds two words only.
  wire signed [ADD_W-1:0] a_re_ext_s6 = mult_s6 ? ZERO : {{(ADD_W - CIR_W) {a_re_s6[CIR_W-1]}}, a_re_s6};
  wire signed [ADD_W-1:0] a_im_ext_s6 = mult_s6 ? ZERO : {{(ADD_W - CIR_W) {a_im_s6[CIR_W-1]}}, a_im_s6};
  wire signed [ADD_W-1:0] round_s6 = halve_s6 ? 1 : 0;

  reg signed [ADD_W-1:0] a_re_round_s7;
  reg signed [ADD_W-1:0] a_im_round_s7;

  always @(posedge clk) begin
    a_re_round_s7 <= a_re_ext_s6 + round_s6;
    a_im_round_s7 <= a_im_ext_s6 + round_s6;
  end

  // add and subtract
  // The product keeps FFT_PROD_W bits above the rounding point.
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] p_re_whole_s7 = split_pick(p_re_s7);
  wire [SUM_W-1:0] p_im_whole_s7 = split_pick(p_im_s7);
  // verilator lint_on UNUSEDSIGNAL
  wire [SUM_W-1:0] p_re_ext_s7 = {
    {(SUM_W - FFT_PROD_W) {p_re_whole_s7[ROUND_W+FFT_PROD_W-1]}}, p_re_whole_s7[ROUND_W+:FFT_PROD_W]
  };
  wire [SUM_W-1:0] p_im_ext_s7 = {
    {(SUM_W - FFT_PROD_W) {p_im_whole_s7[ROUND_W+FFT_PROD_W-1]}}, p_im_whole_s7[ROUND_W+:FFT_PROD_W]
  };
  wire [SUM_W-1:0] a_re_ext_s7 = {{(SUM_W - ADD_W) {a_re_round_s7[ADD_W-1]}}, a_re_round_s7};
  wire [SUM_W-1:0] a_im_ext_s7 = {{(SUM_W - ADD_W) {a_im_round_s7[ADD_W-1]}}, a_im_round_s7};

  reg [SELECT_W-1:0] sum_re_s8;
  reg [SELECT_W-1:0] sum_im_s8;
  reg [SELECT_W-1:0] dif_re_s8;
  reg [SELECT_W-1:0] dif_im_s8;

  always @(posedge clk) begin
    sum_re_s8 <= split_add(a_re_ext_s7, p_re_ext_s7, 1'b0);
    sum_im_s8 <= split_add(a_im_ext_s7, p_im_ext_s7, 1'b0);
    dif_re_s8 <= split_add(a_re_ext_s7, ~p_re_ext_s7, 1'b1);
    dif_im_s8 <= split_add(a_im_ext_s7, ~p_im_ext_s7, 1'b1);
  end

  // halve
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] sum_re_whole_s8 = split_pick(sum_re_s8);
  wire [SUM_W-1:0] sum_im_whole_s8 = split_pick(sum_im_s8);
  wire [SUM_W-1:0] dif_re_whole_s8 = split_pick(dif_re_s8);
  wire [SUM_W-1:0] dif_im_whole_s8 = split_pick(dif_im_s8);
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ADD_W-1:0] sum_re_word_s8 = sum_re_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] sum_im_word_s8 = sum_im_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] dif_re_word_s8 = dif_re_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] dif_im_word_s8 = dif_im_whole_s8[ADD_W-1:0];
  wire signed [ADD_W-1:0] lo_re_s8 = halve_s8 ? (sum_re_word_s8 >>> 1) : sum_re_word_s8;
  wire signed [ADD_W-1:0] lo_im_s8 = halve_s8 ? (sum_im_word_s8 >>> 1) : sum_im_word_s8;
  wire signed [ADD_W-1:0] hi_re_s8 = mult_s8 ? lo_re_s8 :
      halve_s8 ? (dif_re_word_s8 >>> 1) : dif_re_word_s8;
  wire signed [ADD_W-1:0] hi_im_s8 = mult_s8 ? lo_im_s8 :
      halve_s8 ? (dif_im_word_s8 >>> 1) : dif_im_word_s8;

  // saturate
  function [CIR_W:0] clamp;
    input signed [ADD_W-1:0] value;
    begin
      if (value > OUT_MAX) clamp = {1'b1, OUT_MAX[CIR_W-1:0]};
      else if (value < OUT_MIN) clamp = {1'b1, OUT_MIN[CIR_W-1:0]};
      else clamp = {1'b0, value[CIR_W-1:0]};
    end
  endfunction

  wire [CIR_W:0] lo_re_sat_s8 = clamp(lo_re_s8);
  wire [CIR_W:0] lo_im_sat_s8 = clamp(lo_im_s8);
  wire [CIR_W:0] hi_re_sat_s8 = clamp(hi_re_s8);
  wire [CIR_W:0] hi_im_sat_s8 = clamp(hi_im_s8);

  always @(posedge clk) begin
    fft_lo_s9 <= {lo_im_sat_s8[CIR_W-1:0], lo_re_sat_s8[CIR_W-1:0]};
    fft_hi_s9 <= {hi_im_sat_s8[CIR_W-1:0], hi_re_sat_s8[CIR_W-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_sat_s9 <= 1'b0;
    else
      fft_sat_s9 <= lo_re_sat_s8[CIR_W] | lo_im_sat_s8[CIR_W] | hi_re_sat_s8[CIR_W] |
          hi_im_sat_s8[CIR_W];
  end

endmodule
