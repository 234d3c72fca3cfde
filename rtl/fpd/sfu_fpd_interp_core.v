// We place the first path of a frame to 1/64 sample from the six CIR samples around
// its leading edge. The samples get a common shift so that the largest component
// fills 16 bits, and a 32-phase, 6-tap FIR puts out one point of a 1/8-sample grid
// every two cycles, whose magnitude we square. The first local maximum from half a
// sample before the edge on that is at least as strong as the edge point is refined
// by a parabola through its neighbours.

module sfu_fpd_interp_core #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    fpd_interp_start,
    fpd_interp_edge_index,
    fpd_interp_samples,

    fpd_interp_busy,
    fpd_interp_done,
    fpd_interp_first_path
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd_interp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DIV_STEP_W = 2;
  localparam HALF_ROW_W = INTERP_SLOTS * INTERP_COEF_W;
  localparam HALF_WINDOW_W = 2 * INTERP_SLOTS * INTERP_NORM_W;

  input wire clk;
  input wire rst_n;

  input wire fpd_interp_start;
  input wire [LOG2N-1:0] fpd_interp_edge_index;
  input wire [INTERP_TAPS*CIR_WORD_W-1:0] fpd_interp_samples;

  output reg fpd_interp_busy;
  output reg fpd_interp_done;
  output reg [POS_W-1:0] fpd_interp_first_path;

  // control
  reg fpd_interp_valid_s1;
  reg fpd_interp_valid_s2;
  reg fpd_interp_valid_s3;
  reg fpd_interp_sweep;
  reg [INTERP_POINT_W-1:0] fpd_interp_point;
  reg fpd_interp_half;
  reg [INTERP_LANE_LAT-1:0] fpd_interp_lane_valid;
  reg [INTERP_LANE_LAT-1:0] fpd_interp_lane_half;
  reg [INTERP_SQUARE_LAT-1:0] fpd_interp_square_valid;
  reg fpd_interp_power_valid;
  reg fpd_interp_mag_valid;
  reg [INTERP_POINT_W-1:0] fpd_interp_seen;
  reg fpd_interp_edge_wait;
  reg fpd_interp_replay;
  reg fpd_interp_searched;
  reg fpd_interp_parabola_valid;
  reg fpd_interp_div_active;
  reg [DIV_STEP_W-1:0] fpd_interp_div_step;
  reg fpd_interp_found;

  // data
  reg [INTERP_TAPS*CIR_WORD_W-1:0] fpd_interp_samples_s1;
  reg [LOG2N-1:0] fpd_interp_base_s1;
  reg [INTERP_IN_W-1:0] fpd_interp_span_s2;
  reg [INTERP_SHIFT_W-1:0] fpd_interp_shift_s3;
  reg [INTERP_PARTS*INTERP_NORM_W-1:0] fpd_interp_norm_s4;
  wire [INTERP_TAPS*INTERP_COEF_W-1:0] fpd_interp_row_s4;
  reg [HALF_ROW_W-1:0] fpd_interp_coef_s5;
  reg [HALF_ROW_W-1:0] fpd_interp_coef_copy_s5;
  reg [HALF_WINDOW_W-1:0] fpd_interp_lane_s5;
  // The terms keep product bits 31:14 and the squares never reach bit 31.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*INTERP_SLOTS*INTERP_PRODUCT_W-1:0] fpd_interp_product_s12;
  wire [INTERP_SQUARE_W-1:0] fpd_interp_square_s21;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*INTERP_THIRD_W-1:0] fpd_interp_third_s13;
  reg [INTERP_THIRD_W-1:0] fpd_interp_first_re;
  reg [INTERP_THIRD_W-1:0] fpd_interp_first_im;
  reg [INTERP_POWER_W-1:0] fpd_interp_square_hold;
  reg [INTERP_FINE_W-1:0] fpd_interp_square_operand_s14;
  reg [INTERP_FINE_W-1:0] fpd_interp_fine_im_s14;
  reg [INTERP_POWER_LOW_W:0] fpd_interp_power_low_s22;
  reg [INTERP_POWER_W-INTERP_POWER_LOW_W-1:0] fpd_interp_hold_top_s22;
  reg [INTERP_POWER_W-INTERP_POWER_LOW_W-1:0] fpd_interp_square_top_s22;
  reg [INTERP_MAG_W-1:0] fpd_interp_mag_s23;

  // search state
  reg [INTERP_MAG_W-1:0] fpd_interp_edge_mag;
  reg [INTERP_MAG_W-1:0] fpd_interp_mag_prev;
  reg [INTERP_MAG_W-1:0] fpd_interp_mag_prev2;
  reg fpd_interp_rise;
  wire fpd_interp_replay_next;
  reg fpd_interp_prev_above;
  reg [INTERP_POINT_W-1:0] fpd_interp_pick_point;
  reg [INTERP_MAG_W-1:0] fpd_interp_pick_left;
  reg [INTERP_MAG_W-1:0] fpd_interp_pick_mid;
  reg [INTERP_MAG_W-1:0] fpd_interp_pick_right;
  reg [INTERP_POINT_W-1:0] fpd_interp_best_point;
  reg [INTERP_MAG_W-1:0] fpd_interp_best_mag;

  // parabola and divider
  reg fpd_interp_parabola_half;
  reg fpd_interp_parabola_split;
  reg [INTERP_SIDE_LOW_W:0] fpd_interp_num_low_s89;
  reg [INTERP_SIDE_LOW_W:0] fpd_interp_side_low_s89;
  reg [INTERP_MAG_W-INTERP_SIDE_LOW_W-1:0] fpd_interp_left_top_s89;
  reg [INTERP_MAG_W-INTERP_SIDE_LOW_W-1:0] fpd_interp_right_top_s89;
  reg fpd_interp_parabola_ready;
  reg [INTERP_NUM_W-1:0] fpd_interp_num_s90;
  reg [INTERP_NUM_W-1:0] fpd_interp_side_sum_s90;
  reg fpd_interp_negative_s91;
  reg [INTERP_MAG_W-1:0] fpd_interp_num_abs_s91;
  reg [INTERP_DEN_LOW_W:0] fpd_interp_den_low_s91;
  reg [INTERP_DEN_W-INTERP_DEN_LOW_W-2:0] fpd_interp_mid_top_s91;
  reg [INTERP_DEN_W-INTERP_DEN_LOW_W-2:0] fpd_interp_side_top_s91;
  reg [INTERP_DEN_W-1:0] fpd_interp_den_s92;
  reg [INTERP_DEN_LOW_W:0] fpd_interp_dividend_low_s92;
  reg [INTERP_REM_W-1:0] fpd_interp_rem;
  reg [INTERP_REM_W-1:0] fpd_interp_divisor;
  reg [INTERP_DIV_LOW_W:0] fpd_interp_trial_low;
  reg fpd_interp_div_decide;
  reg [INTERP_QUOT_W-2:0] fpd_interp_quotient;
  reg fpd_interp_finish;
  reg [INTERP_FRAC_W-1:0] fpd_interp_fraction_s99;

  // ------------------------------------------------------------------
  // input capture and normalization
  // ------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_valid_s1 <= 1'b0;
      fpd_interp_valid_s2 <= 1'b0;
      fpd_interp_valid_s3 <= 1'b0;
    end else begin
      fpd_interp_valid_s1 <= fpd_interp_start;
      fpd_interp_valid_s2 <= fpd_interp_valid_s1;
      fpd_interp_valid_s3 <= fpd_interp_valid_s2;
    end
  end

  // The samples stay in these registers until the next start, which the
  // caller must not give while busy.
  always @(posedge clk) begin
    if (fpd_interp_start) begin
      fpd_interp_samples_s1 <= fpd_interp_samples;
      fpd_interp_base_s1 <= fpd_interp_edge_index - 1'b1;
    end
  end

  // span of all twelve components
  reg [INTERP_IN_W-1:0] fpd_interp_span;
  integer part;
  always @(*) begin
    fpd_interp_span = {INTERP_IN_W{1'b0}};
    for (part = 0; part < INTERP_PARTS; part = part + 1) begin
      if (fpd_interp_samples_s1[part*INTERP_IN_W+INTERP_IN_W-1]) begin
        fpd_interp_span = fpd_interp_span | (~fpd_interp_samples_s1[part*INTERP_IN_W+:INTERP_IN_W] + 1'b1);
      end else begin
        fpd_interp_span = fpd_interp_span | fpd_interp_samples_s1[part*INTERP_IN_W+:INTERP_IN_W];
      end
    end
  end

  always @(posedge clk) begin
    fpd_interp_span_s2 <= fpd_interp_span;
  end

  // shift that brings the top set bit to bit 22
  reg [INTERP_SHIFT_W-1:0] fpd_interp_shift;
  integer bit_index;
  always @(*) begin
    fpd_interp_shift = INTERP_NORM_TOP[INTERP_SHIFT_W-1:0];
    for (bit_index = 0; bit_index < INTERP_NORM_TOP; bit_index = bit_index + 1) begin
      if (fpd_interp_span_s2[bit_index]) begin
        fpd_interp_shift = INTERP_NORM_TOP[INTERP_SHIFT_W-1:0] - bit_index[INTERP_SHIFT_W-1:0];
      end
    end
    if (fpd_interp_span_s2[INTERP_IN_W-1:INTERP_NORM_TOP] != {(INTERP_IN_W - INTERP_NORM_TOP) {1'b0}}) begin
      fpd_interp_shift = {INTERP_SHIFT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    fpd_interp_shift_s3 <= fpd_interp_shift;
  end

  // The shifted value always fits 24 bits, because only -2^23 reaches
  // bit 23 and it comes with a zero shift.
  genvar norm_part;
  generate
    for (norm_part = 0; norm_part < INTERP_PARTS; norm_part = norm_part + 1) begin : g_norm
      // the low byte falls off
      /* verilator lint_off UNUSEDSIGNAL */
      wire [INTERP_IN_W-1:0] fpd_interp_scaled;
      /* verilator lint_on UNUSEDSIGNAL */
      assign fpd_interp_scaled = fpd_interp_samples_s1[norm_part*INTERP_IN_W+:INTERP_IN_W] <<
          fpd_interp_shift_s3;

      always @(posedge clk) begin
        if (fpd_interp_valid_s3) begin
          fpd_interp_norm_s4[norm_part*INTERP_NORM_W+:INTERP_NORM_W] <=
              fpd_interp_scaled[INTERP_IN_W-1-:INTERP_NORM_W];
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------
  // fine grid sweep, one point every two cycles
  // ------------------------------------------------------------------

  // Half 0 of a point runs taps 0 to 2 and half 1 taps 3 to 5 through the
  // same multipliers. The edge point goes first, so that the search knows
  // its power before any candidate, and the sweep then skips it.
  reg [INTERP_POINT_W-1:0] fpd_interp_point_next;
  always @(*) begin
    fpd_interp_point_next = fpd_interp_point;
    if (fpd_interp_valid_s3) begin
      fpd_interp_point_next = INTERP_EDGE_POINT[INTERP_POINT_W-1:0];
    end else if (fpd_interp_sweep && fpd_interp_half) begin
      if (fpd_interp_point == INTERP_EDGE_POINT[INTERP_POINT_W-1:0]) begin
        fpd_interp_point_next = {INTERP_POINT_W{1'b0}};
      end else if (fpd_interp_point == INTERP_EDGE_POINT[INTERP_POINT_W-1:0] - 1'b1) begin
        fpd_interp_point_next = INTERP_EDGE_POINT[INTERP_POINT_W-1:0] + 1'b1;
      end else begin
        fpd_interp_point_next = fpd_interp_point + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_sweep <= 1'b0;
      fpd_interp_point <= {INTERP_POINT_W{1'b0}};
      fpd_interp_half <= 1'b0;
      fpd_interp_lane_valid <= {INTERP_LANE_LAT{1'b0}};
      fpd_interp_lane_half <= {INTERP_LANE_LAT{1'b0}};
    end else begin
      fpd_interp_point <= fpd_interp_point_next;
      if (fpd_interp_valid_s3) begin
        fpd_interp_sweep <= 1'b1;
        fpd_interp_half  <= 1'b0;
      end else if (fpd_interp_sweep) begin
        fpd_interp_half <= ~fpd_interp_half;
        if (fpd_interp_half && (fpd_interp_point == INTERP_POINTS[INTERP_POINT_W-1:0] - 1'b1)) begin
          fpd_interp_sweep <= 1'b0;
        end
      end
      fpd_interp_lane_valid <= {fpd_interp_lane_valid[INTERP_LANE_LAT-2:0], fpd_interp_sweep};
      fpd_interp_lane_half  <= {fpd_interp_lane_half[INTERP_LANE_LAT-2:0], fpd_interp_half};
    end
  end

  // The table is read with the next point, a cycle ahead of the lanes, so
  // that both the taps and the samples can take their half in front of a
  // register. No mux then sits in front of the multipliers.
  sfu_fpd_interp_coef u_coef (
      .clk(clk),
      .fpd_interp_coef_point(fpd_interp_point_next),
      .fpd_interp_coef_row(fpd_interp_row_s4)
  );

  // half of the taps and samples
  always @(posedge clk) begin
    fpd_interp_coef_s5 <= fpd_interp_half ? fpd_interp_row_s4[HALF_ROW_W+:HALF_ROW_W] :
        fpd_interp_row_s4[0+:HALF_ROW_W];
    fpd_interp_lane_s5 <= fpd_interp_half ? fpd_interp_norm_s4[HALF_WINDOW_W+:HALF_WINDOW_W] :
        fpd_interp_norm_s4[0+:HALF_WINDOW_W];
  end

  // The imaginary multipliers take their own copy of the taps, which halves
  // the load on each tap register. The attribute keeps synthesis from
  // merging the two equal registers again.
  (* keep *)
  always @(posedge clk) begin
    fpd_interp_coef_copy_s5 <= fpd_interp_half ? fpd_interp_row_s4[HALF_ROW_W+:HALF_ROW_W] :
        fpd_interp_row_s4[0+:HALF_ROW_W];
  end

  // tap products
  genvar slot;
  generate
    for (slot = 0; slot < INTERP_SLOTS; slot = slot + 1) begin : g_slot
      wire [INTERP_COEF_W-1:0] fpd_interp_coef;
      wire [INTERP_COEF_W-1:0] fpd_interp_coef_copy;
      wire [INTERP_NORM_W-1:0] fpd_interp_sample_re;
      wire [INTERP_NORM_W-1:0] fpd_interp_sample_im;

      assign fpd_interp_coef = fpd_interp_coef_s5[slot*INTERP_COEF_W+:INTERP_COEF_W];
      assign fpd_interp_coef_copy = fpd_interp_coef_copy_s5[slot*INTERP_COEF_W+:INTERP_COEF_W];
      assign fpd_interp_sample_re = fpd_interp_lane_s5[(2*slot)*INTERP_NORM_W+:INTERP_NORM_W];
      assign fpd_interp_sample_im = fpd_interp_lane_s5[(2*slot+1)*INTERP_NORM_W+:INTERP_NORM_W];

      sfu_fpd_interp_mul #(
          .A_W(INTERP_NORM_W),
          .B_W(INTERP_COEF_W)
      ) u_mul_re (
          .clk(clk),
          .fpd_interp_mul_a(fpd_interp_sample_re),
          .fpd_interp_mul_b(fpd_interp_coef),
          .fpd_interp_mul_product_s7(fpd_interp_product_s12[(2*slot)*INTERP_PRODUCT_W+:INTERP_PRODUCT_W])
      );

      sfu_fpd_interp_mul #(
          .A_W(INTERP_NORM_W),
          .B_W(INTERP_COEF_W)
      ) u_mul_im (
          .clk(clk),
          .fpd_interp_mul_a(fpd_interp_sample_im),
          .fpd_interp_mul_b(fpd_interp_coef_copy),
          .fpd_interp_mul_product_s7(fpd_interp_product_s12[(2*slot+1)*INTERP_PRODUCT_W+:INTERP_PRODUCT_W])
      );
    end
  endgenerate

  // Terms drop the 14 coefficient fraction bits by truncation. Component c
  // of slot i sits at product index 2i+c.
  genvar component;
  generate
    for (component = 0; component < 2; component = component + 1) begin : g_component
      wire signed [INTERP_TERM_W-1:0] fpd_interp_term0;
      wire signed [INTERP_TERM_W-1:0] fpd_interp_term1;
      wire signed [INTERP_TERM_W-1:0] fpd_interp_term2;

      assign fpd_interp_term0 = fpd_interp_product_s12[(0+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];
      assign fpd_interp_term1 = fpd_interp_product_s12[(2+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];
      assign fpd_interp_term2 = fpd_interp_product_s12[(4+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];

      always @(posedge clk) begin
        fpd_interp_third_s13[component*INTERP_THIRD_W+:INTERP_THIRD_W] <=
            {{2{fpd_interp_term0[INTERP_TERM_W-1]}}, fpd_interp_term0} +
            {{2{fpd_interp_term1[INTERP_TERM_W-1]}}, fpd_interp_term1} +
            {{2{fpd_interp_term2[INTERP_TERM_W-1]}}, fpd_interp_term2};
      end
    end
  endgenerate

  // fine point value, quarter scale
  wire fpd_interp_valid_s13 = fpd_interp_lane_valid[INTERP_LANE_LAT-1];
  wire fpd_interp_half_s13 = fpd_interp_lane_half[INTERP_LANE_LAT-1];
  wire signed [INTERP_THIRD_W-1:0] fpd_interp_third_re = fpd_interp_third_s13[0+:INTERP_THIRD_W];
  wire signed [INTERP_THIRD_W-1:0] fpd_interp_third_im = fpd_interp_third_s13[INTERP_THIRD_W+:INTERP_THIRD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INTERP_SUM_W-1:0] fpd_interp_sum_re;
  wire signed [INTERP_SUM_W-1:0] fpd_interp_sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fpd_interp_sum_re = {fpd_interp_first_re[INTERP_THIRD_W-1], fpd_interp_first_re} +
      {fpd_interp_third_re[INTERP_THIRD_W-1], fpd_interp_third_re};
  assign fpd_interp_sum_im = {fpd_interp_first_im[INTERP_THIRD_W-1], fpd_interp_first_im} +
      {fpd_interp_third_im[INTERP_THIRD_W-1], fpd_interp_third_im};

  always @(posedge clk) begin
    if (fpd_interp_valid_s13 && !fpd_interp_half_s13) begin
      fpd_interp_first_re <= fpd_interp_third_re;
      fpd_interp_first_im <= fpd_interp_third_im;
    end
  end

  // The table's row sums keep the sum below 2^17, so bits 17:2 hold it.
  // The real part goes straight into the squarer's operand register and the
  // imaginary part follows a cycle later, to keep the select mux off the
  // multiplier inputs.
  always @(posedge clk) begin
    if (fpd_interp_valid_s13 && fpd_interp_half_s13) begin
      fpd_interp_square_operand_s14 <= fpd_interp_sum_re[INTERP_FINE_SHIFT+:INTERP_FINE_W];
      fpd_interp_fine_im_s14 <= fpd_interp_sum_im[INTERP_FINE_SHIFT+:INTERP_FINE_W];
    end else if (fpd_interp_square_valid[0]) begin
      fpd_interp_square_operand_s14 <= fpd_interp_fine_im_s14;
    end
  end

  // squared magnitude, real part first on one squarer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_square_valid <= {INTERP_SQUARE_LAT{1'b0}};
      fpd_interp_power_valid <= 1'b0;
      fpd_interp_mag_valid <= 1'b0;
    end else begin
      fpd_interp_square_valid <= {
        fpd_interp_square_valid[INTERP_SQUARE_LAT-2:0], fpd_interp_valid_s13 && fpd_interp_half_s13
      };
      fpd_interp_power_valid <= fpd_interp_square_valid[INTERP_SQUARE_LAT-1];
      fpd_interp_mag_valid <= fpd_interp_power_valid;
    end
  end

  sfu_fpd_interp_mul #(
      .A_W(INTERP_FINE_W),
      .B_W(INTERP_FINE_W)
  ) u_square (
      .clk(clk),
      .fpd_interp_mul_a(fpd_interp_square_operand_s14),
      .fpd_interp_mul_b(fpd_interp_square_operand_s14),
      .fpd_interp_mul_product_s7(fpd_interp_square_s21)
  );

  always @(posedge clk) begin
    if (fpd_interp_square_valid[INTERP_SQUARE_LAT-2]) begin
      fpd_interp_square_hold <= fpd_interp_square_s21[INTERP_POWER_W-1:0];
    end
  end

  // The power is summed in two halves a cycle apart, because the whole
  // 31-bit add left too little slack.
  always @(posedge clk) begin
    if (fpd_interp_square_valid[INTERP_SQUARE_LAT-1]) begin
      fpd_interp_power_low_s22 <= {1'b0, fpd_interp_square_hold[INTERP_POWER_LOW_W-1:0]} +
          {1'b0, fpd_interp_square_s21[INTERP_POWER_LOW_W-1:0]};
      fpd_interp_hold_top_s22 <= fpd_interp_square_hold[INTERP_POWER_W-1:INTERP_POWER_LOW_W];
      fpd_interp_square_top_s22 <= fpd_interp_square_s21[INTERP_POWER_W-1:INTERP_POWER_LOW_W];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_POWER_W-1:0] fpd_interp_power;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fpd_interp_power = {
    fpd_interp_hold_top_s22 + fpd_interp_square_top_s22 +
        {{(INTERP_POWER_W - INTERP_POWER_LOW_W - 1) {1'b0}}, fpd_interp_power_low_s22[INTERP_POWER_LOW_W]},
    fpd_interp_power_low_s22[INTERP_POWER_LOW_W-1:0]
  };

  // The held edge power is loaded in the free cycle after point 7, so the
  // search always takes its input from this register.
  always @(posedge clk) begin
    if (fpd_interp_replay_next) begin
      fpd_interp_mag_s23 <= fpd_interp_edge_mag;
    end else if (fpd_interp_power_valid) begin
      fpd_interp_mag_s23 <= fpd_interp_power[INTERP_POWER_W-1:INTERP_MAG_SHIFT];
    end
  end

  // ------------------------------------------------------------------
  // first local maximum
  // ------------------------------------------------------------------

  // The edge power arrives first and is held. Point 8 is then replayed from
  // it in the free cycle after point 7, so the search walks 0 to 31 in order.

  assign fpd_interp_replay_next = fpd_interp_mag_valid && !fpd_interp_edge_wait &&
      (fpd_interp_seen == INTERP_EDGE_POINT[INTERP_POINT_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_edge_wait <= 1'b0;
      fpd_interp_edge_mag <= {INTERP_MAG_W{1'b0}};
      fpd_interp_replay <= 1'b0;
    end else begin
      if (fpd_interp_valid_s3) begin
        fpd_interp_edge_wait <= 1'b1;
      end else if (fpd_interp_mag_valid && fpd_interp_edge_wait) begin
        fpd_interp_edge_wait <= 1'b0;
        fpd_interp_edge_mag  <= fpd_interp_mag_s23;
      end
      fpd_interp_replay <= fpd_interp_replay_next;
    end
  end

  wire fpd_interp_step = (fpd_interp_mag_valid && !fpd_interp_edge_wait) || fpd_interp_replay;

  // Point j arriving decides candidate j-1 against both neighbours. The
  // last point is 31, so candidates stop at 30 without a check. The rise
  // from j-2 to j-1 and the edge test of j-1 were registered with j-1.
  wire [INTERP_POINT_W-1:0] fpd_interp_candidate = fpd_interp_seen - 1'b1;
  wire fpd_interp_in_range = (fpd_interp_seen > INTERP_FIRST[INTERP_POINT_W-1:0]);
  wire fpd_interp_is_peak = fpd_interp_rise && (fpd_interp_mag_prev >= fpd_interp_mag_s23);
  wire fpd_interp_last_point = (fpd_interp_seen == INTERP_POINTS[INTERP_POINT_W-1:0] - 1'b1);

  // A ripple of the FIR ahead of the edge can form a small maximum. We pass
  // over every maximum below the edge power, because a first path is never
  // weaker than the first sample above the threshold.
  wire fpd_interp_above_edge = fpd_interp_prev_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_seen <= {INTERP_POINT_W{1'b0}};
      fpd_interp_searched <= 1'b0;
      fpd_interp_found <= 1'b0;
      fpd_interp_mag_prev <= {INTERP_MAG_W{1'b0}};
      fpd_interp_mag_prev2 <= {INTERP_MAG_W{1'b0}};
      fpd_interp_rise <= 1'b0;
      fpd_interp_prev_above <= 1'b0;
      fpd_interp_pick_point <= {INTERP_POINT_W{1'b0}};
      fpd_interp_pick_left <= {INTERP_MAG_W{1'b0}};
      fpd_interp_pick_mid <= {INTERP_MAG_W{1'b0}};
      fpd_interp_pick_right <= {INTERP_MAG_W{1'b0}};
      fpd_interp_best_point <= {INTERP_POINT_W{1'b0}};
      fpd_interp_best_mag <= {INTERP_MAG_W{1'b0}};
    end else begin
      fpd_interp_searched <= 1'b0;

      if (fpd_interp_valid_s3) begin
        fpd_interp_seen  <= {INTERP_POINT_W{1'b0}};
        fpd_interp_found <= 1'b0;
      end else if (fpd_interp_step) begin
        fpd_interp_seen <= fpd_interp_seen + 1'b1;
        fpd_interp_mag_prev <= fpd_interp_mag_s23;
        fpd_interp_mag_prev2 <= fpd_interp_mag_prev;
        fpd_interp_rise <= (fpd_interp_mag_s23 > fpd_interp_mag_prev);
        fpd_interp_prev_above <= (fpd_interp_mag_s23 >= fpd_interp_edge_mag);
        fpd_interp_searched <= fpd_interp_last_point;

        // first peak at or above the edge wins
        if (fpd_interp_in_range && fpd_interp_is_peak && fpd_interp_above_edge && !fpd_interp_found) begin
          fpd_interp_found <= 1'b1;
          fpd_interp_pick_point <= fpd_interp_candidate;
          fpd_interp_pick_left <= fpd_interp_mag_prev2;
          fpd_interp_pick_mid <= fpd_interp_mag_prev;
          fpd_interp_pick_right <= fpd_interp_mag_s23;
        end

        // largest candidate, kept in case there is no peak
        if (fpd_interp_in_range && ((fpd_interp_candidate == INTERP_FIRST[INTERP_POINT_W-1:0]) ||
                                (fpd_interp_mag_prev > fpd_interp_best_mag))) begin
          fpd_interp_best_point <= fpd_interp_candidate;
          fpd_interp_best_mag   <= fpd_interp_mag_prev;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // parabola fraction
  // ------------------------------------------------------------------

  // The fraction takes five stages before the divider: the low halves of
  // n and l + r, their high halves, then |n| and the low half of
  // d = 2m - l - r, then its high half with the low half of the dividend
  // 8|n| + d, and the dividend's high half at the divider's set-up. Whole
  // adds of 25 and 26 bits left too little slack.
  wire [INTERP_NUM_W-1:0] fpd_interp_num_next;
  wire [INTERP_NUM_W-1:0] fpd_interp_side_sum_next;
  assign fpd_interp_num_next = {
    {1'b0, fpd_interp_right_top_s89} - {1'b0, fpd_interp_left_top_s89} -
        {{(INTERP_NUM_W - INTERP_SIDE_LOW_W - 1) {1'b0}}, fpd_interp_num_low_s89[INTERP_SIDE_LOW_W]},
    fpd_interp_num_low_s89[INTERP_SIDE_LOW_W-1:0]
  };
  assign fpd_interp_side_sum_next = {
    {1'b0, fpd_interp_left_top_s89} + {1'b0, fpd_interp_right_top_s89} +
        {{(INTERP_NUM_W - INTERP_SIDE_LOW_W - 1) {1'b0}}, fpd_interp_side_low_s89[INTERP_SIDE_LOW_W]},
    fpd_interp_side_low_s89[INTERP_SIDE_LOW_W-1:0]
  };

  wire [INTERP_DEN_W-INTERP_DEN_LOW_W-1:0] fpd_interp_den_high;
  wire [INTERP_DEN_LOW_W:0] fpd_interp_dividend_low_next;
  wire [INTERP_REM_W-INTERP_DEN_LOW_W-1:0] fpd_interp_dividend_high;
  assign fpd_interp_den_high = {1'b0, fpd_interp_mid_top_s91} - {1'b0, fpd_interp_side_top_s91} -
      {{(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}}, fpd_interp_den_low_s91[INTERP_DEN_LOW_W]};
  assign fpd_interp_dividend_low_next = {
    1'b0, fpd_interp_num_abs_s91[INTERP_DEN_LOW_W-4:0], 3'b000
  } + {1'b0, fpd_interp_den_low_s91[INTERP_DEN_LOW_W-1:0]};
  assign fpd_interp_dividend_high = {
    2'b00, fpd_interp_num_abs_s91[INTERP_MAG_W-1:INTERP_DEN_LOW_W-3]
  } + {3'b000, fpd_interp_den_s92[INTERP_DEN_W-1:INTERP_DEN_LOW_W]} +
      {{(INTERP_REM_W - INTERP_DEN_LOW_W - 1) {1'b0}}, fpd_interp_dividend_low_s92[INTERP_DEN_LOW_W]};

  // Every restoring step takes two cycles. The first registers the low
  // half of the trial difference and its borrow, and the second finishes
  // the high half and keeps or drops the difference by its sign.
  wire [INTERP_REM_W-INTERP_DIV_LOW_W:0] fpd_interp_trial_high;
  assign fpd_interp_trial_high = {1'b0, fpd_interp_rem[INTERP_REM_W-1:INTERP_DIV_LOW_W]} -
      {1'b0, fpd_interp_divisor[INTERP_REM_W-1:INTERP_DIV_LOW_W]} -
      {{(INTERP_REM_W - INTERP_DIV_LOW_W) {1'b0}}, fpd_interp_trial_low[INTERP_DIV_LOW_W]};
  wire fpd_interp_fits = ~fpd_interp_trial_high[INTERP_REM_W-INTERP_DIV_LOW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_parabola_half <= 1'b0;
      fpd_interp_parabola_valid <= 1'b0;
      fpd_interp_parabola_split <= 1'b0;
      fpd_interp_num_low_s89 <= {(INTERP_SIDE_LOW_W + 1) {1'b0}};
      fpd_interp_side_low_s89 <= {(INTERP_SIDE_LOW_W + 1) {1'b0}};
      fpd_interp_left_top_s89 <= {(INTERP_MAG_W - INTERP_SIDE_LOW_W) {1'b0}};
      fpd_interp_right_top_s89 <= {(INTERP_MAG_W - INTERP_SIDE_LOW_W) {1'b0}};
      fpd_interp_parabola_ready <= 1'b0;
      fpd_interp_num_s90 <= {INTERP_NUM_W{1'b0}};
      fpd_interp_side_sum_s90 <= {INTERP_NUM_W{1'b0}};
      fpd_interp_negative_s91 <= 1'b0;
      fpd_interp_num_abs_s91 <= {INTERP_MAG_W{1'b0}};
      fpd_interp_den_low_s91 <= {(INTERP_DEN_LOW_W + 1) {1'b0}};
      fpd_interp_mid_top_s91 <= {(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}};
      fpd_interp_side_top_s91 <= {(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}};
      fpd_interp_den_s92 <= {INTERP_DEN_W{1'b0}};
      fpd_interp_dividend_low_s92 <= {(INTERP_DEN_LOW_W + 1) {1'b0}};
      fpd_interp_div_active <= 1'b0;
      fpd_interp_div_decide <= 1'b0;
      fpd_interp_div_step <= {DIV_STEP_W{1'b0}};
      fpd_interp_rem <= {INTERP_REM_W{1'b0}};
      fpd_interp_divisor <= {INTERP_REM_W{1'b0}};
      fpd_interp_trial_low <= {(INTERP_DIV_LOW_W + 1) {1'b0}};
      fpd_interp_quotient <= {(INTERP_QUOT_W - 1) {1'b0}};
    end else begin
      fpd_interp_parabola_half  <= fpd_interp_searched;
      fpd_interp_parabola_valid <= fpd_interp_parabola_half;
      fpd_interp_parabola_split <= fpd_interp_parabola_valid;
      fpd_interp_parabola_ready <= fpd_interp_parabola_split;

      // n = right - left and l + r, low halves first
      if (fpd_interp_searched) begin
        fpd_interp_num_low_s89 <= {1'b0, fpd_interp_pick_right[INTERP_SIDE_LOW_W-1:0]} -
            {1'b0, fpd_interp_pick_left[INTERP_SIDE_LOW_W-1:0]};
        fpd_interp_side_low_s89 <= {1'b0, fpd_interp_pick_left[INTERP_SIDE_LOW_W-1:0]} +
            {1'b0, fpd_interp_pick_right[INTERP_SIDE_LOW_W-1:0]};
        fpd_interp_left_top_s89 <= fpd_interp_pick_left[INTERP_MAG_W-1:INTERP_SIDE_LOW_W];
        fpd_interp_right_top_s89 <= fpd_interp_pick_right[INTERP_MAG_W-1:INTERP_SIDE_LOW_W];
      end

      if (fpd_interp_parabola_half) begin
        fpd_interp_num_s90 <= fpd_interp_num_next;
        fpd_interp_side_sum_s90 <= fpd_interp_side_sum_next;
      end

      // |n| and the low half of d = 2 mid - left - right
      if (fpd_interp_parabola_valid) begin
        fpd_interp_negative_s91 <= fpd_interp_num_s90[INTERP_NUM_W-1];
        fpd_interp_num_abs_s91 <= fpd_interp_num_s90[INTERP_NUM_W-1] ? (~fpd_interp_num_s90[INTERP_MAG_W-1:0] + 1'b1) :
            fpd_interp_num_s90[INTERP_MAG_W-1:0];
        fpd_interp_den_low_s91 <= {1'b0, fpd_interp_pick_mid[INTERP_DEN_LOW_W-2:0], 1'b0} -
            {1'b0, fpd_interp_side_sum_s90[INTERP_DEN_LOW_W-1:0]};
        fpd_interp_mid_top_s91 <= fpd_interp_pick_mid[INTERP_MAG_W-1:INTERP_DEN_LOW_W-1];
        fpd_interp_side_top_s91 <= fpd_interp_side_sum_s90[INTERP_NUM_W-1:INTERP_DEN_LOW_W];
      end

      // high half of d and low half of 8|n| + d
      if (fpd_interp_parabola_split) begin
        fpd_interp_den_s92 <= {fpd_interp_den_high, fpd_interp_den_low_s91[INTERP_DEN_LOW_W-1:0]};
        fpd_interp_dividend_low_s92 <= fpd_interp_dividend_low_next;
      end

      // round(4|n|/d) as floor((8|n| + d) / 2d), the divisor starting at 8d
      if (fpd_interp_parabola_ready) begin
        fpd_interp_div_active <= 1'b1;
        fpd_interp_div_decide <= 1'b0;
        fpd_interp_div_step <= INTERP_QUOT_W[DIV_STEP_W-1:0] - 1'b1;
        fpd_interp_rem <= {
          fpd_interp_dividend_high, fpd_interp_dividend_low_s92[INTERP_DEN_LOW_W-1:0]
        };
        fpd_interp_divisor <= {fpd_interp_den_s92, 3'b000};
        fpd_interp_quotient <= {(INTERP_QUOT_W - 1) {1'b0}};
      end else if (fpd_interp_div_active && !fpd_interp_div_decide) begin
        fpd_interp_div_decide <= 1'b1;
        fpd_interp_trial_low <= {1'b0, fpd_interp_rem[INTERP_DIV_LOW_W-1:0]} -
            {1'b0, fpd_interp_divisor[INTERP_DIV_LOW_W-1:0]};
      end else if (fpd_interp_div_active) begin
        fpd_interp_div_decide <= 1'b0;
        fpd_interp_quotient <= {fpd_interp_quotient[INTERP_QUOT_W-3:0], fpd_interp_fits};
        fpd_interp_divisor <= fpd_interp_divisor >> 1;
        if (fpd_interp_fits) begin
          fpd_interp_rem <= {
            fpd_interp_trial_high[INTERP_REM_W-INTERP_DIV_LOW_W-1:0],
            fpd_interp_trial_low[INTERP_DIV_LOW_W-1:0]
          };
        end
        if (fpd_interp_div_step == {DIV_STEP_W{1'b0}}) begin
          fpd_interp_div_active <= 1'b0;
        end else begin
          fpd_interp_div_step <= fpd_interp_div_step - 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // position in 1/64 sample, modulo N*64
  // ------------------------------------------------------------------

  wire fpd_interp_div_last = fpd_interp_div_active && fpd_interp_div_decide &&
      (fpd_interp_div_step == {DIV_STEP_W{1'b0}});
  wire [INTERP_QUOT_W-1:0] fpd_interp_quotient_done = {fpd_interp_quotient, fpd_interp_fits};
  wire [INTERP_FRAC_W-1:0] fpd_interp_fraction_abs = fpd_interp_found ? {1'b0, fpd_interp_quotient_done} :
      {INTERP_FRAC_W{1'b0}};
  wire [INTERP_FRAC_W-1:0] fpd_interp_fraction = fpd_interp_negative_s91 ? (~fpd_interp_fraction_abs + 1'b1) :
      fpd_interp_fraction_abs;
  wire [INTERP_POINT_W-1:0] fpd_interp_point_taken = fpd_interp_found ? fpd_interp_pick_point :
      fpd_interp_best_point;
  wire [POS_W-1:0] fpd_interp_position = {fpd_interp_base_s1, {TIME_FRAC_W{1'b0}}} +
      {{(POS_W - INTERP_POINT_W - INTERP_STEP_BITS) {1'b0}}, fpd_interp_point_taken,
       {INTERP_STEP_BITS{1'b0}}} +
      {{(POS_W - INTERP_FRAC_W) {fpd_interp_fraction_s99[INTERP_FRAC_W-1]}}, fpd_interp_fraction_s99};

  // The last quotient bit only reaches the fraction register, and the sum
  // follows a cycle later. Both in one cycle missed the clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_interp_finish <= 1'b0;
      fpd_interp_fraction_s99 <= {INTERP_FRAC_W{1'b0}};
      fpd_interp_busy <= 1'b0;
      fpd_interp_done <= 1'b0;
      fpd_interp_first_path <= {POS_W{1'b0}};
    end else begin
      fpd_interp_finish <= fpd_interp_div_last;
      if (fpd_interp_div_last) begin
        fpd_interp_fraction_s99 <= fpd_interp_fraction;
      end

      fpd_interp_done <= fpd_interp_finish;
      if (fpd_interp_start) begin
        fpd_interp_busy <= 1'b1;
      end else if (fpd_interp_done) begin
        fpd_interp_busy <= 1'b0;
      end
      if (fpd_interp_finish) begin
        fpd_interp_first_path <= fpd_interp_position;
      end
    end
  end

endmodule
