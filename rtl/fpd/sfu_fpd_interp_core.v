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

    interp_start,
    interp_edge_index,
    interp_samples,

    interp_busy,
    interp_done,
    interp_first_path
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

  input wire interp_start;
  input wire [LOG2N-1:0] interp_edge_index;
  input wire [INTERP_TAPS*CIR_WORD_W-1:0] interp_samples;

  output reg interp_busy;
  output reg interp_done;
  output reg [POS_W-1:0] interp_first_path;

  // control
  reg interp_valid_s1;
  reg interp_valid_s2;
  reg interp_valid_s3;
  reg interp_sweep;
  reg [INTERP_POINT_W-1:0] interp_point;
  reg interp_half;
  reg [INTERP_LANE_LAT-1:0] interp_lane_valid;
  reg [INTERP_LANE_LAT-1:0] interp_lane_half;
  reg [INTERP_SQUARE_LAT-1:0] interp_square_valid;
  reg interp_power_valid;
  reg interp_mag_valid;
  reg [INTERP_POINT_W-1:0] interp_seen;
  reg interp_edge_wait;
  reg interp_replay;
  reg interp_searched;
  reg interp_parabola_valid;
  reg interp_div_active;
  reg [DIV_STEP_W-1:0] interp_div_step;
  reg interp_found;

  // data
  reg [INTERP_TAPS*CIR_WORD_W-1:0] interp_samples_s1;
  reg [LOG2N-1:0] interp_base_s1;
  reg [INTERP_IN_W-1:0] interp_span_s2;
  reg [INTERP_SHIFT_W-1:0] interp_shift_s3;
  reg [INTERP_PARTS*INTERP_NORM_W-1:0] interp_norm_s4;
  wire [INTERP_TAPS*INTERP_COEF_W-1:0] interp_row_s4;
  reg [HALF_ROW_W-1:0] interp_coef_s5;
  reg [HALF_ROW_W-1:0] interp_coef_copy_s5;
  reg [HALF_WINDOW_W-1:0] interp_lane_s5;
  // The terms keep product bits 31:14 and the squares never reach bit 31.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*INTERP_SLOTS*INTERP_PRODUCT_W-1:0] interp_product_s12;
  wire [INTERP_SQUARE_W-1:0] interp_square_s21;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*INTERP_THIRD_W-1:0] interp_third_s13;
  reg [INTERP_THIRD_W-1:0] interp_first_re;
  reg [INTERP_THIRD_W-1:0] interp_first_im;
  reg [INTERP_POWER_W-1:0] interp_square_hold;
  reg [INTERP_FINE_W-1:0] interp_square_operand_s14;
  reg [INTERP_FINE_W-1:0] interp_fine_im_s14;
  reg [INTERP_POWER_LOW_W:0] interp_power_low_s22;
  reg [INTERP_POWER_W-INTERP_POWER_LOW_W-1:0] interp_hold_top_s22;
  reg [INTERP_POWER_W-INTERP_POWER_LOW_W-1:0] interp_square_top_s22;
  reg [INTERP_MAG_W-1:0] interp_mag_s23;

  // search state
  reg [INTERP_MAG_W-1:0] interp_edge_mag;
  reg [INTERP_MAG_W-1:0] interp_mag_prev;
  reg [INTERP_MAG_W-1:0] interp_mag_prev2;
  reg interp_rise;
  wire interp_replay_next;
  reg interp_prev_above;
  reg [INTERP_POINT_W-1:0] interp_pick_point;
  reg [INTERP_MAG_W-1:0] interp_pick_left;
  reg [INTERP_MAG_W-1:0] interp_pick_mid;
  reg [INTERP_MAG_W-1:0] interp_pick_right;
  reg [INTERP_POINT_W-1:0] interp_best_point;
  reg [INTERP_MAG_W-1:0] interp_best_mag;

  // parabola and divider
  reg interp_parabola_half;
  reg interp_parabola_split;
  reg [INTERP_SIDE_LOW_W:0] interp_num_low;
  reg [INTERP_SIDE_LOW_W:0] interp_side_low;
  reg [INTERP_MAG_W-INTERP_SIDE_LOW_W-1:0] interp_left_top;
  reg [INTERP_MAG_W-INTERP_SIDE_LOW_W-1:0] interp_right_top;
  reg interp_parabola_ready;
  reg [INTERP_NUM_W-1:0] interp_num;
  reg [INTERP_NUM_W-1:0] interp_side_sum;
  reg interp_negative;
  reg [INTERP_MAG_W-1:0] interp_num_abs;
  reg [INTERP_DEN_LOW_W:0] interp_den_low;
  reg [INTERP_DEN_W-INTERP_DEN_LOW_W-2:0] interp_mid_top;
  reg [INTERP_DEN_W-INTERP_DEN_LOW_W-2:0] interp_side_top;
  reg [INTERP_DEN_W-1:0] interp_den;
  reg [INTERP_DEN_LOW_W:0] interp_dividend_low;
  reg [INTERP_REM_W-1:0] interp_rem;
  reg [INTERP_REM_W-1:0] interp_divisor;
  reg [INTERP_DIV_LOW_W:0] interp_trial_low;
  reg interp_div_decide;
  reg [INTERP_QUOT_W-2:0] interp_quotient;
  reg interp_finish;
  reg [INTERP_FRAC_W-1:0] interp_fraction_final;

  // ------------------------------------------------------------------
  // input capture and normalization
  // ------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_valid_s1 <= 1'b0;
      interp_valid_s2 <= 1'b0;
      interp_valid_s3 <= 1'b0;
    end else begin
      interp_valid_s1 <= interp_start;
      interp_valid_s2 <= interp_valid_s1;
      interp_valid_s3 <= interp_valid_s2;
    end
  end

  // The samples stay in these registers until the next start, which the
  // caller must not give while busy.
  always @(posedge clk) begin
    if (interp_start) begin
      interp_samples_s1 <= interp_samples;
      interp_base_s1 <= interp_edge_index - 1'b1;
    end
  end

  // span of all twelve components
  reg [INTERP_IN_W-1:0] interp_span;
  integer part;
  always @(*) begin
    interp_span = {INTERP_IN_W{1'b0}};
    for (part = 0; part < INTERP_PARTS; part = part + 1) begin
      if (interp_samples_s1[part*INTERP_IN_W+INTERP_IN_W-1]) begin
        interp_span = interp_span | (~interp_samples_s1[part*INTERP_IN_W+:INTERP_IN_W] + 1'b1);
      end else begin
        interp_span = interp_span | interp_samples_s1[part*INTERP_IN_W+:INTERP_IN_W];
      end
    end
  end

  always @(posedge clk) begin
    interp_span_s2 <= interp_span;
  end

  // shift that brings the top set bit to bit 22
  reg [INTERP_SHIFT_W-1:0] interp_shift;
  integer bit_index;
  always @(*) begin
    interp_shift = INTERP_NORM_TOP[INTERP_SHIFT_W-1:0];
    for (bit_index = 0; bit_index < INTERP_NORM_TOP; bit_index = bit_index + 1) begin
      if (interp_span_s2[bit_index]) begin
        interp_shift = INTERP_NORM_TOP[INTERP_SHIFT_W-1:0] - bit_index[INTERP_SHIFT_W-1:0];
      end
    end
    if (interp_span_s2[INTERP_IN_W-1:INTERP_NORM_TOP] != {(INTERP_IN_W - INTERP_NORM_TOP) {1'b0}}) begin
      interp_shift = {INTERP_SHIFT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    interp_shift_s3 <= interp_shift;
  end

  // The shifted value always fits 24 bits, because only -2^23 reaches
  // bit 23 and it comes with a zero shift.
  genvar norm_part;
  generate
    for (norm_part = 0; norm_part < INTERP_PARTS; norm_part = norm_part + 1) begin : g_norm
      // the low byte falls off
      /* verilator lint_off UNUSEDSIGNAL */
      wire [INTERP_IN_W-1:0] interp_scaled;
      /* verilator lint_on UNUSEDSIGNAL */
      assign interp_scaled = interp_samples_s1[norm_part*INTERP_IN_W+:INTERP_IN_W] <<
          interp_shift_s3;

      always @(posedge clk) begin
        if (interp_valid_s3) begin
          interp_norm_s4[norm_part*INTERP_NORM_W+:INTERP_NORM_W] <=
              interp_scaled[INTERP_IN_W-1-:INTERP_NORM_W];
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
  reg [INTERP_POINT_W-1:0] interp_point_next;
  always @(*) begin
    interp_point_next = interp_point;
    if (interp_valid_s3) begin
      interp_point_next = INTERP_EDGE_POINT[INTERP_POINT_W-1:0];
    end else if (interp_sweep && interp_half) begin
      if (interp_point == INTERP_EDGE_POINT[INTERP_POINT_W-1:0]) begin
        interp_point_next = {INTERP_POINT_W{1'b0}};
      end else if (interp_point == INTERP_EDGE_POINT[INTERP_POINT_W-1:0] - 1'b1) begin
        interp_point_next = INTERP_EDGE_POINT[INTERP_POINT_W-1:0] + 1'b1;
      end else begin
        interp_point_next = interp_point + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_sweep <= 1'b0;
      interp_point <= {INTERP_POINT_W{1'b0}};
      interp_half <= 1'b0;
      interp_lane_valid <= {INTERP_LANE_LAT{1'b0}};
      interp_lane_half <= {INTERP_LANE_LAT{1'b0}};
    end else begin
      interp_point <= interp_point_next;
      if (interp_valid_s3) begin
        interp_sweep <= 1'b1;
        interp_half  <= 1'b0;
      end else if (interp_sweep) begin
        interp_half <= ~interp_half;
        if (interp_half && (interp_point == INTERP_POINTS[INTERP_POINT_W-1:0] - 1'b1)) begin
          interp_sweep <= 1'b0;
        end
      end
      interp_lane_valid <= {interp_lane_valid[INTERP_LANE_LAT-2:0], interp_sweep};
      interp_lane_half  <= {interp_lane_half[INTERP_LANE_LAT-2:0], interp_half};
    end
  end

  // The table is read with the next point, a cycle ahead of the lanes, so
  // that both the taps and the samples can take their half in front of a
  // register. No mux then sits in front of the multipliers.
  sfu_fpd_interp_coef u_coef (
      .clk(clk),
      .interp_coef_point(interp_point_next),
      .interp_coef_row(interp_row_s4)
  );

  // half of the taps and samples
  always @(posedge clk) begin
    interp_coef_s5 <= interp_half ? interp_row_s4[HALF_ROW_W+:HALF_ROW_W] :
        interp_row_s4[0+:HALF_ROW_W];
    interp_lane_s5 <= interp_half ? interp_norm_s4[HALF_WINDOW_W+:HALF_WINDOW_W] :
        interp_norm_s4[0+:HALF_WINDOW_W];
  end

  // The imaginary multipliers take their own copy of the taps, which halves
  // the load on each tap register. The attribute keeps synthesis from
  // merging the two equal registers again.
  (* keep *)
  always @(posedge clk) begin
    interp_coef_copy_s5 <= interp_half ? interp_row_s4[HALF_ROW_W+:HALF_ROW_W] :
        interp_row_s4[0+:HALF_ROW_W];
  end

  // tap products
  genvar slot;
  generate
    for (slot = 0; slot < INTERP_SLOTS; slot = slot + 1) begin : g_slot
      wire [INTERP_COEF_W-1:0] interp_coef;
      wire [INTERP_COEF_W-1:0] interp_coef_copy;
      wire [INTERP_NORM_W-1:0] interp_sample_re;
      wire [INTERP_NORM_W-1:0] interp_sample_im;

      assign interp_coef = interp_coef_s5[slot*INTERP_COEF_W+:INTERP_COEF_W];
      assign interp_coef_copy = interp_coef_copy_s5[slot*INTERP_COEF_W+:INTERP_COEF_W];
      assign interp_sample_re = interp_lane_s5[(2*slot)*INTERP_NORM_W+:INTERP_NORM_W];
      assign interp_sample_im = interp_lane_s5[(2*slot+1)*INTERP_NORM_W+:INTERP_NORM_W];

      sfu_fpd_interp_mul #(
          .A_W(INTERP_NORM_W),
          .B_W(INTERP_COEF_W)
      ) u_mul_re (
          .clk(clk),
          .interp_mul_a(interp_sample_re),
          .interp_mul_b(interp_coef),
          .interp_mul_product_s7(interp_product_s12[(2*slot)*INTERP_PRODUCT_W+:INTERP_PRODUCT_W])
      );

      sfu_fpd_interp_mul #(
          .A_W(INTERP_NORM_W),
          .B_W(INTERP_COEF_W)
      ) u_mul_im (
          .clk(clk),
          .interp_mul_a(interp_sample_im),
          .interp_mul_b(interp_coef_copy),
          .interp_mul_product_s7(interp_product_s12[(2*slot+1)*INTERP_PRODUCT_W+:INTERP_PRODUCT_W])
      );
    end
  endgenerate

  // Terms drop the 14 coefficient fraction bits by truncation. Component c
  // of slot i sits at product index 2i+c.
  genvar component;
  generate
    for (component = 0; component < 2; component = component + 1) begin : g_component
      wire signed [INTERP_TERM_W-1:0] interp_term0;
      wire signed [INTERP_TERM_W-1:0] interp_term1;
      wire signed [INTERP_TERM_W-1:0] interp_term2;

      assign interp_term0 = interp_product_s12[(0+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];
      assign interp_term1 = interp_product_s12[(2+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];
      assign interp_term2 = interp_product_s12[(4+component)*INTERP_PRODUCT_W+INTERP_COEF_FRAC+:INTERP_TERM_W];

      always @(posedge clk) begin
        interp_third_s13[component*INTERP_THIRD_W+:INTERP_THIRD_W] <=
            {{2{interp_term0[INTERP_TERM_W-1]}}, interp_term0} +
            {{2{interp_term1[INTERP_TERM_W-1]}}, interp_term1} +
            {{2{interp_term2[INTERP_TERM_W-1]}}, interp_term2};
      end
    end
  endgenerate

  // fine point value, quarter scale
  wire interp_valid_s13 = interp_lane_valid[INTERP_LANE_LAT-1];
  wire interp_half_s13 = interp_lane_half[INTERP_LANE_LAT-1];
  wire signed [INTERP_THIRD_W-1:0] interp_third_re = interp_third_s13[0+:INTERP_THIRD_W];
  wire signed [INTERP_THIRD_W-1:0] interp_third_im = interp_third_s13[INTERP_THIRD_W+:INTERP_THIRD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INTERP_SUM_W-1:0] interp_sum_re;
  wire signed [INTERP_SUM_W-1:0] interp_sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign interp_sum_re = {interp_first_re[INTERP_THIRD_W-1], interp_first_re} +
      {interp_third_re[INTERP_THIRD_W-1], interp_third_re};
  assign interp_sum_im = {interp_first_im[INTERP_THIRD_W-1], interp_first_im} +
      {interp_third_im[INTERP_THIRD_W-1], interp_third_im};

  always @(posedge clk) begin
    if (interp_valid_s13 && !interp_half_s13) begin
      interp_first_re <= interp_third_re;
      interp_first_im <= interp_third_im;
    end
  end

  // The table's row sums keep the sum below 2^17, so bits 17:2 hold it.
  // The real part goes straight into the squarer's operand register and the
  // imaginary part follows a cycle later, to keep the select mux off the
  // multiplier inputs.
  always @(posedge clk) begin
    if (interp_valid_s13 && interp_half_s13) begin
      interp_square_operand_s14 <= interp_sum_re[INTERP_FINE_SHIFT+:INTERP_FINE_W];
      interp_fine_im_s14 <= interp_sum_im[INTERP_FINE_SHIFT+:INTERP_FINE_W];
    end else if (interp_square_valid[0]) begin
      interp_square_operand_s14 <= interp_fine_im_s14;
    end
  end

  // squared magnitude, real part first on one squarer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_square_valid <= {INTERP_SQUARE_LAT{1'b0}};
      interp_power_valid <= 1'b0;
      interp_mag_valid <= 1'b0;
    end else begin
      interp_square_valid <= {
        interp_square_valid[INTERP_SQUARE_LAT-2:0], interp_valid_s13 && interp_half_s13
      };
      interp_power_valid <= interp_square_valid[INTERP_SQUARE_LAT-1];
      interp_mag_valid <= interp_power_valid;
    end
  end

  sfu_fpd_interp_mul #(
      .A_W(INTERP_FINE_W),
      .B_W(INTERP_FINE_W)
  ) u_square (
      .clk(clk),
      .interp_mul_a(interp_square_operand_s14),
      .interp_mul_b(interp_square_operand_s14),
      .interp_mul_product_s7(interp_square_s21)
  );

  always @(posedge clk) begin
    if (interp_square_valid[INTERP_SQUARE_LAT-2]) begin
      interp_square_hold <= interp_square_s21[INTERP_POWER_W-1:0];
    end
  end

  // The power is summed in two halves a cycle apart, because the whole
  // 31-bit add left too little slack.
  always @(posedge clk) begin
    if (interp_square_valid[INTERP_SQUARE_LAT-1]) begin
      interp_power_low_s22 <= {1'b0, interp_square_hold[INTERP_POWER_LOW_W-1:0]} +
          {1'b0, interp_square_s21[INTERP_POWER_LOW_W-1:0]};
      interp_hold_top_s22 <= interp_square_hold[INTERP_POWER_W-1:INTERP_POWER_LOW_W];
      interp_square_top_s22 <= interp_square_s21[INTERP_POWER_W-1:INTERP_POWER_LOW_W];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_POWER_W-1:0] interp_power;
  /* verilator lint_on UNUSEDSIGNAL */
  assign interp_power = {
    interp_hold_top_s22 + interp_square_top_s22 +
        {{(INTERP_POWER_W - INTERP_POWER_LOW_W - 1) {1'b0}}, interp_power_low_s22[INTERP_POWER_LOW_W]},
    interp_power_low_s22[INTERP_POWER_LOW_W-1:0]
  };

  // The held edge power is loaded in the free cycle after point 7, so the
  // search always takes its input from this register.
  always @(posedge clk) begin
    if (interp_replay_next) begin
      interp_mag_s23 <= interp_edge_mag;
    end else if (interp_power_valid) begin
      interp_mag_s23 <= interp_power[INTERP_POWER_W-1:INTERP_MAG_SHIFT];
    end
  end

  // ------------------------------------------------------------------
  // first local maximum
  // ------------------------------------------------------------------

  // The edge power arrives first and is held. Point 8 is then replayed from
  // it in the free cycle after point 7, so the search walks 0 to 31 in order.

  assign interp_replay_next = interp_mag_valid && !interp_edge_wait &&
      (interp_seen == INTERP_EDGE_POINT[INTERP_POINT_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_edge_wait <= 1'b0;
      interp_edge_mag <= {INTERP_MAG_W{1'b0}};
      interp_replay <= 1'b0;
    end else begin
      if (interp_valid_s3) begin
        interp_edge_wait <= 1'b1;
      end else if (interp_mag_valid && interp_edge_wait) begin
        interp_edge_wait <= 1'b0;
        interp_edge_mag  <= interp_mag_s23;
      end
      interp_replay <= interp_replay_next;
    end
  end

  wire interp_step = (interp_mag_valid && !interp_edge_wait) || interp_replay;

  // Point j arriving decides candidate j-1 against both neighbours. The
  // last point is 31, so candidates stop at 30 without a check. The rise
  // from j-2 to j-1 and the edge test of j-1 were registered with j-1.
  wire [INTERP_POINT_W-1:0] interp_candidate = interp_seen - 1'b1;
  wire interp_in_range = (interp_seen > INTERP_FIRST[INTERP_POINT_W-1:0]);
  wire interp_is_peak = interp_rise && (interp_mag_prev >= interp_mag_s23);
  wire interp_last_point = (interp_seen == INTERP_POINTS[INTERP_POINT_W-1:0] - 1'b1);

  // A ripple of the FIR ahead of the edge can form a small maximum. We pass
  // over every maximum below the edge power, because a first path is never
  // weaker than the first sample above the threshold.
  wire interp_above_edge = interp_prev_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_seen <= {INTERP_POINT_W{1'b0}};
      interp_searched <= 1'b0;
      interp_found <= 1'b0;
      interp_mag_prev <= {INTERP_MAG_W{1'b0}};
      interp_mag_prev2 <= {INTERP_MAG_W{1'b0}};
      interp_rise <= 1'b0;
      interp_prev_above <= 1'b0;
      interp_pick_point <= {INTERP_POINT_W{1'b0}};
      interp_pick_left <= {INTERP_MAG_W{1'b0}};
      interp_pick_mid <= {INTERP_MAG_W{1'b0}};
      interp_pick_right <= {INTERP_MAG_W{1'b0}};
      interp_best_point <= {INTERP_POINT_W{1'b0}};
      interp_best_mag <= {INTERP_MAG_W{1'b0}};
    end else begin
      interp_searched <= 1'b0;

      if (interp_valid_s3) begin
        interp_seen  <= {INTERP_POINT_W{1'b0}};
        interp_found <= 1'b0;
      end else if (interp_step) begin
        interp_seen <= interp_seen + 1'b1;
        interp_mag_prev <= interp_mag_s23;
        interp_mag_prev2 <= interp_mag_prev;
        interp_rise <= (interp_mag_s23 > interp_mag_prev);
        interp_prev_above <= (interp_mag_s23 >= interp_edge_mag);
        interp_searched <= interp_last_point;

        // first peak at or above the edge wins
        if (interp_in_range && interp_is_peak && interp_above_edge && !interp_found) begin
          interp_found <= 1'b1;
          interp_pick_point <= interp_candidate;
          interp_pick_left <= interp_mag_prev2;
          interp_pick_mid <= interp_mag_prev;
          interp_pick_right <= interp_mag_s23;
        end

        // largest candidate, kept in case there is no peak
        if (interp_in_range && ((interp_candidate == INTERP_FIRST[INTERP_POINT_W-1:0]) ||
                                (interp_mag_prev > interp_best_mag))) begin
          interp_best_point <= interp_candidate;
          interp_best_mag   <= interp_mag_prev;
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
  wire [INTERP_NUM_W-1:0] interp_num_next;
  wire [INTERP_NUM_W-1:0] interp_side_sum_next;
  assign interp_num_next = {
    {1'b0, interp_right_top} - {1'b0, interp_left_top} -
        {{(INTERP_NUM_W - INTERP_SIDE_LOW_W - 1) {1'b0}}, interp_num_low[INTERP_SIDE_LOW_W]},
    interp_num_low[INTERP_SIDE_LOW_W-1:0]
  };
  assign interp_side_sum_next = {
    {1'b0, interp_left_top} + {1'b0, interp_right_top} +
        {{(INTERP_NUM_W - INTERP_SIDE_LOW_W - 1) {1'b0}}, interp_side_low[INTERP_SIDE_LOW_W]},
    interp_side_low[INTERP_SIDE_LOW_W-1:0]
  };

  wire [INTERP_DEN_W-INTERP_DEN_LOW_W-1:0] interp_den_high;
  wire [INTERP_DEN_LOW_W:0] interp_dividend_low_next;
  wire [INTERP_REM_W-INTERP_DEN_LOW_W-1:0] interp_dividend_high;
  assign interp_den_high = {1'b0, interp_mid_top} - {1'b0, interp_side_top} -
      {{(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}}, interp_den_low[INTERP_DEN_LOW_W]};
  assign interp_dividend_low_next = {
    1'b0, interp_num_abs[INTERP_DEN_LOW_W-4:0], 3'b000
  } + {1'b0, interp_den_low[INTERP_DEN_LOW_W-1:0]};
  assign interp_dividend_high = {
    2'b00, interp_num_abs[INTERP_MAG_W-1:INTERP_DEN_LOW_W-3]
  } + {3'b000, interp_den[INTERP_DEN_W-1:INTERP_DEN_LOW_W]} +
      {{(INTERP_REM_W - INTERP_DEN_LOW_W - 1) {1'b0}}, interp_dividend_low[INTERP_DEN_LOW_W]};

  // Every restoring step takes two cycles. The first registers the low
  // half of the trial difference and its borrow, and the second finishes
  // the high half and keeps or drops the difference by its sign.
  wire [INTERP_REM_W-INTERP_DIV_LOW_W:0] interp_trial_high;
  assign interp_trial_high = {1'b0, interp_rem[INTERP_REM_W-1:INTERP_DIV_LOW_W]} -
      {1'b0, interp_divisor[INTERP_REM_W-1:INTERP_DIV_LOW_W]} -
      {{(INTERP_REM_W - INTERP_DIV_LOW_W) {1'b0}}, interp_trial_low[INTERP_DIV_LOW_W]};
  wire interp_fits = ~interp_trial_high[INTERP_REM_W-INTERP_DIV_LOW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_parabola_half <= 1'b0;
      interp_parabola_valid <= 1'b0;
      interp_parabola_split <= 1'b0;
      interp_num_low <= {(INTERP_SIDE_LOW_W + 1) {1'b0}};
      interp_side_low <= {(INTERP_SIDE_LOW_W + 1) {1'b0}};
      interp_left_top <= {(INTERP_MAG_W - INTERP_SIDE_LOW_W) {1'b0}};
      interp_right_top <= {(INTERP_MAG_W - INTERP_SIDE_LOW_W) {1'b0}};
      interp_parabola_ready <= 1'b0;
      interp_num <= {INTERP_NUM_W{1'b0}};
      interp_side_sum <= {INTERP_NUM_W{1'b0}};
      interp_negative <= 1'b0;
      interp_num_abs <= {INTERP_MAG_W{1'b0}};
      interp_den_low <= {(INTERP_DEN_LOW_W + 1) {1'b0}};
      interp_mid_top <= {(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}};
      interp_side_top <= {(INTERP_DEN_W - INTERP_DEN_LOW_W - 1) {1'b0}};
      interp_den <= {INTERP_DEN_W{1'b0}};
      interp_dividend_low <= {(INTERP_DEN_LOW_W + 1) {1'b0}};
      interp_div_active <= 1'b0;
      interp_div_decide <= 1'b0;
      interp_div_step <= {DIV_STEP_W{1'b0}};
      interp_rem <= {INTERP_REM_W{1'b0}};
      interp_divisor <= {INTERP_REM_W{1'b0}};
      interp_trial_low <= {(INTERP_DIV_LOW_W + 1) {1'b0}};
      interp_quotient <= {(INTERP_QUOT_W - 1) {1'b0}};
    end else begin
      interp_parabola_half  <= interp_searched;
      interp_parabola_valid <= interp_parabola_half;
      interp_parabola_split <= interp_parabola_valid;
      interp_parabola_ready <= interp_parabola_split;

      // n = right - left and l + r, low halves first
      if (interp_searched) begin
        interp_num_low <= {1'b0, interp_pick_right[INTERP_SIDE_LOW_W-1:0]} -
            {1'b0, interp_pick_left[INTERP_SIDE_LOW_W-1:0]};
        interp_side_low <= {1'b0, interp_pick_left[INTERP_SIDE_LOW_W-1:0]} +
            {1'b0, interp_pick_right[INTERP_SIDE_LOW_W-1:0]};
        interp_left_top <= interp_pick_left[INTERP_MAG_W-1:INTERP_SIDE_LOW_W];
        interp_right_top <= interp_pick_right[INTERP_MAG_W-1:INTERP_SIDE_LOW_W];
      end

      if (interp_parabola_half) begin
        interp_num <= interp_num_next;
        interp_side_sum <= interp_side_sum_next;
      end

      // |n| and the low half of d = 2 mid - left - right
      if (interp_parabola_valid) begin
        interp_negative <= interp_num[INTERP_NUM_W-1];
        interp_num_abs <= interp_num[INTERP_NUM_W-1] ? (~interp_num[INTERP_MAG_W-1:0] + 1'b1) :
            interp_num[INTERP_MAG_W-1:0];
        interp_den_low <= {1'b0, interp_pick_mid[INTERP_DEN_LOW_W-2:0], 1'b0} -
            {1'b0, interp_side_sum[INTERP_DEN_LOW_W-1:0]};
        interp_mid_top <= interp_pick_mid[INTERP_MAG_W-1:INTERP_DEN_LOW_W-1];
        interp_side_top <= interp_side_sum[INTERP_NUM_W-1:INTERP_DEN_LOW_W];
      end

      // high half of d and low half of 8|n| + d
      if (interp_parabola_split) begin
        interp_den <= {interp_den_high, interp_den_low[INTERP_DEN_LOW_W-1:0]};
        interp_dividend_low <= interp_dividend_low_next;
      end

      // round(4|n|/d) as floor((8|n| + d) / 2d), the divisor starting at 8d
      if (interp_parabola_ready) begin
        interp_div_active <= 1'b1;
        interp_div_decide <= 1'b0;
        interp_div_step <= INTERP_QUOT_W[DIV_STEP_W-1:0] - 1'b1;
        interp_rem <= {interp_dividend_high, interp_dividend_low[INTERP_DEN_LOW_W-1:0]};
        interp_divisor <= {interp_den, 3'b000};
        interp_quotient <= {(INTERP_QUOT_W - 1) {1'b0}};
      end else if (interp_div_active && !interp_div_decide) begin
        interp_div_decide <= 1'b1;
        interp_trial_low <= {1'b0, interp_rem[INTERP_DIV_LOW_W-1:0]} -
            {1'b0, interp_divisor[INTERP_DIV_LOW_W-1:0]};
      end else if (interp_div_active) begin
        interp_div_decide <= 1'b0;
        interp_quotient <= {interp_quotient[INTERP_QUOT_W-3:0], interp_fits};
        interp_divisor <= interp_divisor >> 1;
        if (interp_fits) begin
          interp_rem <= {
            interp_trial_high[INTERP_REM_W-INTERP_DIV_LOW_W-1:0],
            interp_trial_low[INTERP_DIV_LOW_W-1:0]
          };
        end
        if (interp_div_step == {DIV_STEP_W{1'b0}}) begin
          interp_div_active <= 1'b0;
        end else begin
          interp_div_step <= interp_div_step - 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // position in 1/64 sample, modulo N*64
  // ------------------------------------------------------------------

  wire interp_div_last = interp_div_active && interp_div_decide &&
      (interp_div_step == {DIV_STEP_W{1'b0}});
  wire [INTERP_QUOT_W-1:0] interp_quotient_done = {interp_quotient, interp_fits};
  wire [INTERP_FRAC_W-1:0] interp_fraction_abs = interp_found ? {1'b0, interp_quotient_done} :
      {INTERP_FRAC_W{1'b0}};
  wire [INTERP_FRAC_W-1:0] interp_fraction = interp_negative ? (~interp_fraction_abs + 1'b1) :
      interp_fraction_abs;
  wire [INTERP_POINT_W-1:0] interp_point_taken = interp_found ? interp_pick_point :
      interp_best_point;
  wire [POS_W-1:0] interp_position = {interp_base_s1, {TIME_FRAC_W{1'b0}}} +
      {{(POS_W - INTERP_POINT_W - INTERP_STEP_BITS) {1'b0}}, interp_point_taken,
       {INTERP_STEP_BITS{1'b0}}} +
      {{(POS_W - INTERP_FRAC_W) {interp_fraction_final[INTERP_FRAC_W-1]}}, interp_fraction_final};

  // The last quotient bit only reaches the fraction register, and the sum
  // follows a cycle later. Both in one cycle missed the clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_finish <= 1'b0;
      interp_fraction_final <= {INTERP_FRAC_W{1'b0}};
      interp_busy <= 1'b0;
      interp_done <= 1'b0;
      interp_first_path <= {POS_W{1'b0}};
    end else begin
      interp_finish <= interp_div_last;
      if (interp_div_last) begin
        interp_fraction_final <= interp_fraction;
      end

      interp_done <= interp_finish;
      if (interp_start) begin
        interp_busy <= 1'b1;
      end else if (interp_done) begin
        interp_busy <= 1'b0;
      end
      if (interp_finish) begin
        interp_first_path <= interp_position;
      end
    end
  end

endmodule
