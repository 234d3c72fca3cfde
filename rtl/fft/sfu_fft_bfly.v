// Radix-2 butterfly with a pipelined complex multiplier.
// We rotate the upper input by the twiddle and then form a + w*b and a - w*b,
// halving with rounding when the pass asks for it. In the spectrum multiply
// pass the adder is bypassed and both outputs carry the halved product. The
// imaginary part of b meets the negated twiddle, the low half of b a second
// copy of the twiddles, and the low twiddle half a second copy of b, so that
// no operand register drives more than a quarter of the quarter products.

module sfu_fft_bfly (
    input wire clk,
    input wire rst_n,

    input wire [47:0] fft_a_s2,
    input wire [47:0] fft_b_s2,
    input wire [47:0] fft_b_copy_s2,
    input wire [17:0] fft_tw_re_s2,
    input wire [17:0] fft_tw_im_s2,
    input wire [17:0] fft_tw_re_neg_s2,
    input wire [17:0] fft_tw_im_neg_s2,
    input wire [71:0] fft_tw_copy_s2,
    input wire fft_halve_s2,
    input wire fft_mult_s2,

    output reg [47:0] fft_lo_s6,
    output reg [47:0] fft_hi_s6,
    output reg fft_sat_s6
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
  localparam signed [SUM_W-1:0] PROD_ROUND = 1 << (ROUND_W - 1);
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
  wire signed [FFT_MUL_HIGH_W-1:0] cb_re_high_s2 = fft_b_copy_s2[CIR_W-1:FFT_MUL_SPLIT];
  wire signed [FFT_MUL_HIGH_W-1:0] cb_im_high_s2 = fft_b_copy_s2[FFT_WORD_W-1:CIR_W+FFT_MUL_SPLIT];
  wire signed [LOW_W-1:0] cb_re_low_s2 = {1'b0, fft_b_copy_s2[FFT_MUL_SPLIT-1:0]};
  wire signed [LOW_W-1:0] cb_im_low_s2 = {1'b0, fft_b_copy_s2[CIR_W+FFT_MUL_SPLIT-1:CIR_W]};
  wire signed [TW_HIGH_W-1:0] w_re_high_s2 = fft_tw_re_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] w_im_high_s2 = fft_tw_im_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] w_re_low_s2 = {1'b0, fft_tw_re_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] w_im_low_s2 = {1'b0, fft_tw_im_s2[TW_SPLIT-1:0]};
  wire signed [TW_HIGH_W-1:0] nw_re_high_s2 = fft_tw_re_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] nw_im_high_s2 = fft_tw_im_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] nw_re_low_s2 = {1'b0, fft_tw_re_neg_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] nw_im_low_s2 = {1'b0, fft_tw_im_neg_s2[TW_SPLIT-1:0]};

  // copy of the four twiddles for the low data half
  wire [FFT_TW_W-1:0] copy_re_s2 = fft_tw_copy_s2[0+:FFT_TW_W];
  wire [FFT_TW_W-1:0] copy_im_s2 = fft_tw_copy_s2[FFT_TW_W+:FFT_TW_W];
  wire [FFT_TW_W-1:0] copy_re_neg_s2 = fft_tw_copy_s2[2*FFT_TW_W+:FFT_TW_W];
  wire [FFT_TW_W-1:0] copy_im_neg_s2 = fft_tw_copy_s2[3*FFT_TW_W+:FFT_TW_W];
  wire signed [TW_HIGH_W-1:0] cw_re_high_s2 = copy_re_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] cw_im_high_s2 = copy_im_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] cw_re_low_s2 = {1'b0, copy_re_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] cw_im_low_s2 = {1'b0, copy_im_s2[TW_SPLIT-1:0]};
  wire signed [TW_HIGH_W-1:0] cnw_re_high_s2 = copy_re_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_HIGH_W-1:0] cnw_im_high_s2 = copy_im_neg_s2[FFT_TW_W-1:TW_SPLIT];
  wire signed [TW_LOW_W-1:0] cnw_re_low_s2 = {1'b0, copy_re_neg_s2[TW_SPLIT-1:0]};
  wire signed [TW_LOW_W-1:0] cnw_im_low_s2 = {1'b0, copy_im_neg_s2[TW_SPLIT-1:0]};

  // partial products
  // Both operands are split, because a product with the whole twiddle missed
  // the clock at the slow corner. The quarter products are summed at once in
  // the next stage. The ii and ir products hold -b_im*w_im and -b_im*w_re.
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] rr_high_top_s3;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ii_high_top_s3;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ri_high_top_s3;
  reg signed [FFT_MUL_HIGH_W+TW_HIGH_W-1:0] ir_high_top_s3;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] rr_high_bottom_s3;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ii_high_bottom_s3;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ri_high_bottom_s3;
  reg signed [FFT_MUL_HIGH_W+TW_LOW_W-1:0] ir_high_bottom_s3;
  reg signed [LOW_W+TW_HIGH_W-1:0] rr_low_top_s3;
  reg signed [LOW_W+TW_HIGH_W-1:0] ii_low_top_s3;
  reg signed [LOW_W+TW_HIGH_W-1:0] ri_low_top_s3;
  reg signed [LOW_W+TW_HIGH_W-1:0] ir_low_top_s3;
  reg signed [LOW_W+TW_LOW_W-1:0] rr_low_bottom_s3;
  reg signed [LOW_W+TW_LOW_W-1:0] ii_low_bottom_s3;
  reg signed [LOW_W+TW_LOW_W-1:0] ri_low_bottom_s3;
  reg signed [LOW_W+TW_LOW_W-1:0] ir_low_bottom_s3;

  always @(posedge clk) begin
    rr_high_top_s3 <= b_re_high_s2 * w_re_high_s2;
    ii_high_top_s3 <= b_im_high_s2 * nw_im_high_s2;
    ri_high_top_s3 <= b_re_high_s2 * w_im_high_s2;
    ir_high_top_s3 <= b_im_high_s2 * nw_re_high_s2;
    rr_high_bottom_s3 <= cb_re_high_s2 * w_re_low_s2;
    ii_high_bottom_s3 <= cb_im_high_s2 * nw_im_low_s2;
    ri_high_bottom_s3 <= cb_re_high_s2 * w_im_low_s2;
    ir_high_bottom_s3 <= cb_im_high_s2 * nw_re_low_s2;
    rr_low_top_s3 <= b_re_low_s2 * cw_re_high_s2;
    ii_low_top_s3 <= b_im_low_s2 * cnw_im_high_s2;
    ri_low_top_s3 <= b_re_low_s2 * cw_im_high_s2;
    ir_low_top_s3 <= b_im_low_s2 * cnw_re_high_s2;
    rr_low_bottom_s3 <= cb_re_low_s2 * cw_re_low_s2;
    ii_low_bottom_s3 <= cb_im_low_s2 * cnw_im_low_s2;
    ri_low_bottom_s3 <= cb_re_low_s2 * cw_im_low_s2;
    ir_low_bottom_s3 <= cb_im_low_s2 * cnw_re_low_s2;
  end

  // whole partial products
  // The quarter products widen by their sign, as all operands are signed.
  // verilator lint_off WIDTHEXPAND
  wire signed [SUM_W-1:0] rr_high_s3 = (rr_high_top_s3 <<< TW_SPLIT) + rr_high_bottom_s3;
  wire signed [SUM_W-1:0] ii_high_s3 = (ii_high_top_s3 <<< TW_SPLIT) + ii_high_bottom_s3;
  wire signed [SUM_W-1:0] ri_high_s3 = (ri_high_top_s3 <<< TW_SPLIT) + ri_high_bottom_s3;
  wire signed [SUM_W-1:0] ir_high_s3 = (ir_high_top_s3 <<< TW_SPLIT) + ir_high_bottom_s3;
  wire signed [SUM_W-1:0] rr_low_s3 = (rr_low_top_s3 <<< TW_SPLIT) + rr_low_bottom_s3;
  wire signed [SUM_W-1:0] ii_low_s3 = (ii_low_top_s3 <<< TW_SPLIT) + ii_low_bottom_s3;
  wire signed [SUM_W-1:0] ri_low_s3 = (ri_low_top_s3 <<< TW_SPLIT) + ri_low_bottom_s3;
  wire signed [SUM_W-1:0] ir_low_s3 = (ir_low_top_s3 <<< TW_SPLIT) + ir_low_bottom_s3;
  // verilator lint_on WIDTHEXPAND

  // partial sums
  reg signed  [SUM_W-1:0] re_high_s4;
  reg signed  [SUM_W-1:0] im_high_s4;
  reg signed  [SUM_W-1:0] re_low_s4;
  reg signed  [SUM_W-1:0] im_low_s4;

  always @(posedge clk) begin
    re_high_s4 <= rr_high_s3 + ii_high_s3;
    im_high_s4 <= ri_high_s3 - ir_high_s3;
    re_low_s4  <= rr_low_s3 + ii_low_s3;
    im_low_s4  <= ri_low_s3 - ir_low_s3;
  end

  // The low sum only contributes its carries above the split, so we add its
  // upper bits to the high sum and round once at the twiddle's binary point.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] re_full_s4 = re_high_s4 + (re_low_s4 >>> FFT_MUL_SPLIT) + PROD_ROUND;
  wire signed [SUM_W-1:0] im_full_s4 = im_high_s4 + (im_low_s4 >>> FFT_MUL_SPLIT) + PROD_ROUND;
  // verilator lint_on UNUSEDSIGNAL

  reg signed [FFT_PROD_W-1:0] p_re_s5;
  reg signed [FFT_PROD_W-1:0] p_im_s5;

  always @(posedge clk) begin
    p_re_s5 <= re_full_s4[ROUND_W+:FFT_PROD_W];
    p_im_s5 <= im_full_s4[ROUND_W+:FFT_PROD_W];
  end

  // upper operand and control alongside the multiplier
  reg signed [CIR_W-1:0] a_re_s3;
  reg signed [CIR_W-1:0] a_im_s3;
  reg signed [CIR_W-1:0] a_re_s4;
  reg signed [CIR_W-1:0] a_im_s4;

  always @(posedge clk) begin
    a_re_s3 <= a_re_s2;
    a_im_s3 <= a_im_s2;
    a_re_s4 <= a_re_s3;
    a_im_s4 <= a_im_s3;
  end

  reg halve_s3;
  reg halve_s4;
  reg halve_s5;
  reg mult_s3;
  reg mult_s4;
  reg mult_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halve_s3 <= 1'b0;
      halve_s4 <= 1'b0;
      halve_s5 <= 1'b0;
      mult_s3  <= 1'b0;
      mult_s4  <= 1'b0;
      mult_s5  <= 1'b0;
    end else begin
      halve_s3 <= fft_halve_s2;
      halve_s4 <= halve_s3;
      halve_s5 <= halve_s4;
      mult_s3  <= fft_mult_s2;
      mult_s4  <= mult_s3;
      mult_s5  <= mult_s4;
    end
  end

  // add, subtract and halve
  // The rounding bit joins the upper operand a cycle early, so that the last
  // stage adds two words only.
  wire signed [ADD_W-1:0] a_re_ext_s4 = mult_s4 ? ZERO : {{(ADD_W - CIR_W) {a_re_s4[CIR_W-1]}}, a_re_s4};
  wire signed [ADD_W-1:0] a_im_ext_s4 = mult_s4 ? ZERO : {{(ADD_W - CIR_W) {a_im_s4[CIR_W-1]}}, a_im_s4};
  wire signed [ADD_W-1:0] round_s4 = halve_s4 ? 1 : 0;

  reg signed [ADD_W-1:0] a_re_round_s5;
  reg signed [ADD_W-1:0] a_im_round_s5;

  always @(posedge clk) begin
    a_re_round_s5 <= a_re_ext_s4 + round_s4;
    a_im_round_s5 <= a_im_ext_s4 + round_s4;
  end

  wire signed [ADD_W-1:0] sum_re_s5 = a_re_round_s5 + p_re_s5;
  wire signed [ADD_W-1:0] sum_im_s5 = a_im_round_s5 + p_im_s5;
  wire signed [ADD_W-1:0] dif_re_s5 = a_re_round_s5 - p_re_s5;
  wire signed [ADD_W-1:0] dif_im_s5 = a_im_round_s5 - p_im_s5;
  wire signed [ADD_W-1:0] lo_re_s5 = halve_s5 ? (sum_re_s5 >>> 1) : sum_re_s5;
  wire signed [ADD_W-1:0] lo_im_s5 = halve_s5 ? (sum_im_s5 >>> 1) : sum_im_s5;
  wire signed [ADD_W-1:0] hi_re_s5 = mult_s5 ? lo_re_s5 : halve_s5 ? (dif_re_s5 >>> 1) : dif_re_s5;
  wire signed [ADD_W-1:0] hi_im_s5 = mult_s5 ? lo_im_s5 : halve_s5 ? (dif_im_s5 >>> 1) : dif_im_s5;

  // saturate
  function [CIR_W:0] clamp;
    input signed [ADD_W-1:0] value;
    begin
      if (value > OUT_MAX) clamp = {1'b1, OUT_MAX[CIR_W-1:0]};
      else if (value < OUT_MIN) clamp = {1'b1, OUT_MIN[CIR_W-1:0]};
      else clamp = {1'b0, value[CIR_W-1:0]};
    end
  endfunction

  wire [CIR_W:0] lo_re_sat_s5 = clamp(lo_re_s5);
  wire [CIR_W:0] lo_im_sat_s5 = clamp(lo_im_s5);
  wire [CIR_W:0] hi_re_sat_s5 = clamp(hi_re_s5);
  wire [CIR_W:0] hi_im_sat_s5 = clamp(hi_im_s5);

  always @(posedge clk) begin
    fft_lo_s6 <= {lo_im_sat_s5[CIR_W-1:0], lo_re_sat_s5[CIR_W-1:0]};
    fft_hi_s6 <= {hi_im_sat_s5[CIR_W-1:0], hi_re_sat_s5[CIR_W-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_sat_s6 <= 1'b0;
    else
      fft_sat_s6 <= lo_re_sat_s5[CIR_W] | lo_im_sat_s5[CIR_W] | hi_re_sat_s5[CIR_W] |
          hi_im_sat_s5[CIR_W];
  end

endmodule
