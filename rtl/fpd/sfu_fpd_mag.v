// Magnitude max(|re|, |im|) + min(|re|, |im|) / 2 of one CIR group, four stages

module sfu_fpd_mag #(
    parameter FFT_N = 1024
) (
    clk,
    fpd_cir_data,
    fpd_mag_s4
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [LANES*CIR_WORD_W-1:0] fpd_cir_data;
  output reg [LANES*MAG_W-1:0] fpd_mag_s4;

  reg [LANES*CIR_W-1:0] fpd_abs_re_s1;
  reg [LANES*CIR_W-1:0] fpd_abs_im_s1;
  reg [LANES*CIR_W-1:0] fpd_max_s2;
  // the halving drops bit 0 of the smaller component
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LANES*CIR_W-1:0] fpd_min_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LANES*(MAG_LOW_W+1)-1:0] fpd_sum_low_s3;
  reg [LANES*(CIR_W-MAG_LOW_W)-1:0] fpd_max_top_s3;
  reg [LANES*(CIR_W-MAG_LOW_W)-1:0] fpd_min_top_s3;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CIR_W-1:0] fpd_re;
      wire [CIR_W-1:0] fpd_im;
      wire [CIR_W-1:0] fpd_abs_re;
      wire [CIR_W-1:0] fpd_abs_im;
      wire fpd_im_bigger;

      // absolute values, -2^23 fits the unsigned width
      assign fpd_re = fpd_cir_data[lane*CIR_WORD_W+:CIR_W];
      assign fpd_im = fpd_cir_data[lane*CIR_WORD_W+CIR_W+:CIR_W];
      assign fpd_abs_re = fpd_re[CIR_W-1] ? (~fpd_re + 1'b1) : fpd_re;
      assign fpd_abs_im = fpd_im[CIR_W-1] ? (~fpd_im + 1'b1) : fpd_im;

      always @(posedge clk) begin
        fpd_abs_re_s1[lane*CIR_W+:CIR_W] <= fpd_abs_re;
        fpd_abs_im_s1[lane*CIR_W+:CIR_W] <= fpd_abs_im;
      end

      // max plus half the min
      // The compare picks max and min in one stage and the add follows in
      // the next. Compare and add in one cycle missed the clock.
      assign fpd_im_bigger = (fpd_abs_im_s1[lane*CIR_W+:CIR_W] > fpd_abs_re_s1[lane*CIR_W+:CIR_W]);

      always @(posedge clk) begin
        fpd_max_s2[lane*CIR_W+:CIR_W] <= fpd_im_bigger ? fpd_abs_im_s1[lane*CIR_W+:CIR_W] :
            fpd_abs_re_s1[lane*CIR_W+:CIR_W];
        fpd_min_s2[lane*CIR_W+:CIR_W] <= fpd_im_bigger ? fpd_abs_re_s1[lane*CIR_W+:CIR_W] :
            fpd_abs_im_s1[lane*CIR_W+:CIR_W];
      end

      // The sum takes its low half in one stage and the top with the carry
      // in the next, because the whole 25-bit add left too little slack.
      always @(posedge clk) begin
        fpd_sum_low_s3[lane*(MAG_LOW_W+1)+:MAG_LOW_W+1] <=
            {1'b0, fpd_max_s2[lane*CIR_W+:MAG_LOW_W]} +
            {1'b0, fpd_min_s2[lane*CIR_W+1+:MAG_LOW_W]};
        fpd_max_top_s3[lane*(CIR_W-MAG_LOW_W)+:CIR_W-MAG_LOW_W] <=
            fpd_max_s2[lane*CIR_W+MAG_LOW_W+:CIR_W-MAG_LOW_W];
        fpd_min_top_s3[lane*(CIR_W-MAG_LOW_W)+:CIR_W-MAG_LOW_W] <= {
          1'b0, fpd_min_s2[lane*CIR_W+MAG_LOW_W+1+:CIR_W-MAG_LOW_W-1]
        };
      end

      always @(posedge clk) begin
        fpd_mag_s4[lane*MAG_W+:MAG_W] <= {
          {1'b0, fpd_max_top_s3[lane*(CIR_W-MAG_LOW_W)+:CIR_W-MAG_LOW_W]} +
              {1'b0, fpd_min_top_s3[lane*(CIR_W-MAG_LOW_W)+:CIR_W-MAG_LOW_W]} +
              {{(CIR_W - MAG_LOW_W) {1'b0}}, fpd_sum_low_s3[lane*(MAG_LOW_W+1)+MAG_LOW_W]},
          fpd_sum_low_s3[lane*(MAG_LOW_W+1)+:MAG_LOW_W]
        };
      end
    end
  endgenerate

endmodule
