// Squared coherence and power ratio of the path, through one divider.
// We square the normalized values from four pieces each and multiply the
// energies the same way, add x^2 + y^2 in two halves, turn the powers of two
// into a shift of the numerator, and divide the ratio first, because its
// operands are ready first. A negative exponent shifts the numerator right,
// which keeps the floor exact: floor(floor(a / 2^k) / b) equals
// floor(a / (2^k b)).

module sfu_aoa_angle_quality #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    quality_start,
    quality_abort,
    quality_x,
    quality_y,
    quality_e_a,
    quality_e_b,
    quality_shift,
    quality_shift_a,
    quality_shift_b,

    quality_done,
    quality_coherence,
    quality_ratio
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_angle.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire quality_start;
  input wire quality_abort;
  input wire [AOA_NORM_W-1:0] quality_x;
  input wire [AOA_NORM_W-1:0] quality_y;
  input wire [AOA_NORM_W-1:0] quality_e_a;
  input wire [AOA_NORM_W-1:0] quality_e_b;
  input wire [AOA_SHIFT_W-1:0] quality_shift;
  input wire [AOA_SHIFT_W-1:0] quality_shift_a;
  input wire [AOA_SHIFT_W-1:0] quality_shift_b;

  output reg quality_done;
  output reg [AOA_QUALITY_W-1:0] quality_coherence;
  output reg [AOA_QUALITY_W-1:0] quality_ratio;

  localparam HALF_W = AOA_NORM_W / 2;
  localparam PARTIAL_W = AOA_NORM_W + HALF_W;
  localparam QUARTER_W = AOA_NORM_W / 4;
  localparam PIECE_W = AOA_NORM_W + QUARTER_W;
  localparam NUM_W = AOA_DIV_NUM_W;
  localparam DEN_W = AOA_DIV_DEN_W;
  localparam SQUARE_W = AOA_SQUARE_W;
  localparam HALF_SQUARE_W = SQUARE_W / 2;

  localparam QUALITY_IDLE = 2'd0;
  localparam QUALITY_PREPARE = 2'd1;
  localparam QUALITY_RATIO = 2'd2;
  localparam QUALITY_COHERENCE = 2'd3;

  // stage 1: partial products on nibbles of one operand, and the exponents
  reg signed [PIECE_W-1:0] quality_x_piece0_s1;
  reg signed [PIECE_W-1:0] quality_x_piece1_s1;
  reg signed [PIECE_W-1:0] quality_x_piece2_s1;
  reg signed [PIECE_W-1:0] quality_x_piece3_s1;
  reg signed [PIECE_W-1:0] quality_y_piece0_s1;
  reg signed [PIECE_W-1:0] quality_y_piece1_s1;
  reg signed [PIECE_W-1:0] quality_y_piece2_s1;
  reg signed [PIECE_W-1:0] quality_y_piece3_s1;
  reg [PIECE_W-1:0] quality_e_piece0_s1;
  reg [PIECE_W-1:0] quality_e_piece1_s1;
  reg [PIECE_W-1:0] quality_e_piece2_s1;
  reg [PIECE_W-1:0] quality_e_piece3_s1;
  reg [AOA_NORM_W-1:0] quality_e_a_s1;
  reg [AOA_NORM_W-1:0] quality_e_b_s1;
  reg [AOA_EXPONENT_W-1:0] quality_ratio_exponent_s1;
  reg [AOA_EXPONENT_W-1:0] quality_coherence_exponent_s1;

  // stage 2: halves of the squares and of e_A * e_B, and the ratio's operands
  reg signed [PARTIAL_W-1:0] quality_x_low_s2;
  reg signed [PARTIAL_W-1:0] quality_x_high_s2;
  reg signed [PARTIAL_W-1:0] quality_y_low_s2;
  reg signed [PARTIAL_W-1:0] quality_y_high_s2;
  reg [PARTIAL_W-1:0] quality_e_low_s2;
  reg [PARTIAL_W-1:0] quality_e_high_s2;
  reg [AOA_NORM_W-1:0] quality_e_a_s2;
  reg [AOA_EXPONENT_W-1:0] quality_coherence_exponent_s2;
  reg [NUM_W-1:0] quality_ratio_dividend_s2;
  reg quality_ratio_zero_s2;

  // stage 3: squares and e_A * e_B
  reg [SQUARE_W-1:0] quality_x_square_s3;
  reg [SQUARE_W-1:0] quality_y_square_s3;
  reg [SQUARE_W-1:0] quality_e_product_s3;
  reg [AOA_EXPONENT_W-1:0] quality_coherence_exponent_s3;

  // stage 4: low half of x^2 + y^2 with its carry
  reg [HALF_SQUARE_W:0] quality_sum_low_s4;
  reg [HALF_SQUARE_W-1:0] quality_x_square_high_s4;
  reg [HALF_SQUARE_W-1:0] quality_y_square_high_s4;
  reg [SQUARE_W-1:0] quality_e_product_s4;
  reg [AOA_EXPONENT_W-1:0] quality_coherence_exponent_s4;

  // stage 5: x^2 + y^2
  reg [SQUARE_W-1:0] quality_square_sum_s5;
  reg [SQUARE_W-1:0] quality_e_product_s5;
  reg [AOA_EXPONENT_W-1:0] quality_coherence_exponent_s5;

  // stage 6: the coherence's operands, kept while the ratio divides
  reg [NUM_W-1:0] quality_coherence_dividend_s6;
  reg [DEN_W-1:0] quality_coherence_divisor_s6;
  reg quality_coherence_zero_s6;
  reg quality_coherence_saturate_s6;

  // Sequencer and divider

  reg [1:0] quality_state;
  reg quality_valid_s1;
  reg quality_valid_s2;
  reg quality_div_start;
  reg [NUM_W-1:0] quality_dividend;
  reg [DEN_W-1:0] quality_divisor;
  wire [AOA_DIV_TRIPLE_W-1:0] quality_triple;

  wire quality_div_done;
  wire [AOA_QUALITY_W-1:0] quality_div_quotient;
  wire quality_div_overflow;
  // The sequencer counts on the divider's done alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire quality_div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_state <= QUALITY_IDLE;
      quality_valid_s1 <= 1'b0;
      quality_valid_s2 <= 1'b0;
      quality_div_start <= 1'b0;
      quality_done <= 1'b0;
      quality_coherence <= {AOA_QUALITY_W{1'b0}};
      quality_ratio <= {AOA_QUALITY_W{1'b0}};
    end else begin
      quality_done <= 1'b0;
      quality_div_start <= 1'b0;
      quality_valid_s1 <= quality_start && !quality_abort;
      quality_valid_s2 <= quality_valid_s1 && !quality_abort;

      if (quality_abort) begin
        quality_state <= QUALITY_IDLE;
      end else begin
        case (quality_state)
          QUALITY_IDLE: begin
            if (quality_start) begin
              quality_state <= QUALITY_PREPARE;
            end
          end

          QUALITY_PREPARE: begin
            if (quality_valid_s2) begin
              quality_state <= QUALITY_RATIO;
              quality_div_start <= 1'b1;
            end
          end

          QUALITY_RATIO: begin
            if (quality_div_done) begin
              quality_state <= QUALITY_COHERENCE;
              quality_div_start <= 1'b1;
              quality_ratio <= (quality_ratio_zero_s2 || quality_div_overflow) ? AOA_QUALITY_MAX :
                  quality_div_quotient;
            end
          end

          QUALITY_COHERENCE: begin
            if (quality_div_done) begin
              quality_state <= QUALITY_IDLE;
              quality_done  <= 1'b1;
              if (quality_coherence_zero_s6) begin
                quality_coherence <= {AOA_QUALITY_W{1'b0}};
              end else if (quality_coherence_saturate_s6 || quality_div_overflow) begin
                quality_coherence <= AOA_QUALITY_MAX;
              end else begin
                quality_coherence <= quality_div_quotient;
              end
            end
          end

          default: begin
            quality_state <= QUALITY_IDLE;
          end
        endcase
      end
    end
  end

  // ratio operands in, then the coherence operands once the ratio is out
  always @(posedge clk) begin
    if (quality_state == QUALITY_PREPARE && quality_valid_s2) begin
      quality_dividend <= quality_ratio_dividend_s2;
      quality_divisor  <= {{(DEN_W - AOA_NORM_W) {1'b0}}, quality_e_a_s2};
    end else if (quality_state == QUALITY_RATIO && quality_div_done) begin
      quality_dividend <= quality_coherence_dividend_s6;
      quality_divisor  <= quality_coherence_divisor_s6;
    end
  end

  // 3d in two stages, in time for the divider's second cycle
  sfu_aoa_add #(
      .WIDTH(AOA_DIV_TRIPLE_W)
  ) u_triple (
      .clk(clk),
      .aoa_add_a({1'b0, quality_divisor, 1'b0}),
      .aoa_add_b({2'b00, quality_divisor}),
      .aoa_add_sum(quality_triple)
  );

  sfu_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUOT_W(AOA_QUALITY_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(quality_div_start),
      .div_numerator(quality_dividend),
      .div_denominator(quality_divisor),
      .div_triple_in(quality_triple),
      .div_busy(quality_div_busy),
      .div_done(quality_div_done),
      .div_quotient(quality_div_quotient),
      .div_overflow(quality_div_overflow)
  );

  // Stage 1

  wire signed [AOA_NORM_W-1:0] quality_x_signed = quality_x;
  wire signed [AOA_NORM_W-1:0] quality_y_signed = quality_y;
  wire signed [QUARTER_W:0] quality_x_nibble0 = {1'b0, quality_x[QUARTER_W-1:0]};
  wire signed [QUARTER_W:0] quality_x_nibble1 = {1'b0, quality_x[2*QUARTER_W-1:QUARTER_W]};
  wire signed [QUARTER_W:0] quality_x_nibble2 = {1'b0, quality_x[3*QUARTER_W-1:2*QUARTER_W]};
  wire signed [QUARTER_W:0] quality_x_nibble3 = {
    quality_x[AOA_NORM_W-1], quality_x[AOA_NORM_W-1:3*QUARTER_W]
  };
  wire signed [QUARTER_W:0] quality_y_nibble0 = {1'b0, quality_y[QUARTER_W-1:0]};
  wire signed [QUARTER_W:0] quality_y_nibble1 = {1'b0, quality_y[2*QUARTER_W-1:QUARTER_W]};
  wire signed [QUARTER_W:0] quality_y_nibble2 = {1'b0, quality_y[3*QUARTER_W-1:2*QUARTER_W]};
  wire signed [QUARTER_W:0] quality_y_nibble3 = {
    quality_y[AOA_NORM_W-1], quality_y[AOA_NORM_W-1:3*QUARTER_W]
  };
  wire [AOA_EXPONENT_W-1:0] quality_shift_double = {
    {(AOA_EXPONENT_W - AOA_SHIFT_W - 1) {1'b0}}, quality_shift, 1'b0
  };
  wire [AOA_EXPONENT_W-1:0] quality_shift_a_wide = {
    {(AOA_EXPONENT_W - AOA_SHIFT_W) {1'b0}}, quality_shift_a
  };
  wire [AOA_EXPONENT_W-1:0] quality_shift_b_wide = {
    {(AOA_EXPONENT_W - AOA_SHIFT_W) {1'b0}}, quality_shift_b
  };

  always @(posedge clk) begin
    quality_x_piece0_s1 <= quality_x_signed * quality_x_nibble0;
    quality_x_piece1_s1 <= quality_x_signed * quality_x_nibble1;
    quality_x_piece2_s1 <= quality_x_signed * quality_x_nibble2;
    quality_x_piece3_s1 <= quality_x_signed * quality_x_nibble3;
    quality_y_piece0_s1 <= quality_y_signed * quality_y_nibble0;
    quality_y_piece1_s1 <= quality_y_signed * quality_y_nibble1;
    quality_y_piece2_s1 <= quality_y_signed * quality_y_nibble2;
    quality_y_piece3_s1 <= quality_y_signed * quality_y_nibble3;
    quality_e_piece0_s1 <= quality_e_a * quality_e_b[QUARTER_W-1:0];
    quality_e_piece1_s1 <= quality_e_a * quality_e_b[2*QUARTER_W-1:QUARTER_W];
    quality_e_piece2_s1 <= quality_e_a * quality_e_b[3*QUARTER_W-1:2*QUARTER_W];
    quality_e_piece3_s1 <= quality_e_a * quality_e_b[AOA_NORM_W-1:3*QUARTER_W];
    quality_e_a_s1 <= quality_e_a;
    quality_e_b_s1 <= quality_e_b;
    quality_ratio_exponent_s1 <= quality_shift_b_wide - quality_shift_a_wide +
        AOA_RATIO_BIAS[AOA_EXPONENT_W-1:0];
    quality_coherence_exponent_s1 <= quality_shift_double - quality_shift_a_wide -
        quality_shift_b_wide + AOA_COHERENCE_BIAS[AOA_EXPONENT_W-1:0];
  end

  // Stage 2

  wire quality_ratio_left_s1 = !quality_ratio_exponent_s1[AOA_EXPONENT_W-1];
  wire [AOA_EXPONENT_W-1:0] quality_ratio_amount_s1 = quality_ratio_left_s1 ? quality_ratio_exponent_s1 :
      -quality_ratio_exponent_s1;
  wire [NUM_W-1:0] quality_e_b_wide_s1 = {{(NUM_W - AOA_NORM_W) {1'b0}}, quality_e_b_s1};

  // The pieces of a square are signed and summed modulo 2^PARTIAL_W, which
  // holds every half of the square.
  wire [PARTIAL_W-1:0] quality_x_piece0_wide_s1 = {
    {(PARTIAL_W - PIECE_W) {quality_x_piece0_s1[PIECE_W-1]}}, quality_x_piece0_s1
  };
  wire [PARTIAL_W-1:0] quality_x_piece2_wide_s1 = {
    {(PARTIAL_W - PIECE_W) {quality_x_piece2_s1[PIECE_W-1]}}, quality_x_piece2_s1
  };
  wire [PARTIAL_W-1:0] quality_y_piece0_wide_s1 = {
    {(PARTIAL_W - PIECE_W) {quality_y_piece0_s1[PIECE_W-1]}}, quality_y_piece0_s1
  };
  wire [PARTIAL_W-1:0] quality_y_piece2_wide_s1 = {
    {(PARTIAL_W - PIECE_W) {quality_y_piece2_s1[PIECE_W-1]}}, quality_y_piece2_s1
  };

  always @(posedge clk) begin
    quality_x_low_s2 <= {quality_x_piece1_s1, {QUARTER_W{1'b0}}} + quality_x_piece0_wide_s1;
    quality_x_high_s2 <= {quality_x_piece3_s1, {QUARTER_W{1'b0}}} + quality_x_piece2_wide_s1;
    quality_y_low_s2 <= {quality_y_piece1_s1, {QUARTER_W{1'b0}}} + quality_y_piece0_wide_s1;
    quality_y_high_s2 <= {quality_y_piece3_s1, {QUARTER_W{1'b0}}} + quality_y_piece2_wide_s1;
    quality_e_low_s2 <= {quality_e_piece1_s1, {QUARTER_W{1'b0}}} +
        {{(PARTIAL_W - PIECE_W) {1'b0}}, quality_e_piece0_s1};
    quality_e_high_s2 <= {quality_e_piece3_s1, {QUARTER_W{1'b0}}} +
        {{(PARTIAL_W - PIECE_W) {1'b0}}, quality_e_piece2_s1};
    quality_e_a_s2 <= quality_e_a_s1;
    quality_ratio_zero_s2 <= (quality_e_a_s1 == {AOA_NORM_W{1'b0}});
    quality_ratio_dividend_s2 <= quality_ratio_left_s1 ? (quality_e_b_wide_s1 << quality_ratio_amount_s1) :
        (quality_e_b_wide_s1 >> quality_ratio_amount_s1);
    quality_coherence_exponent_s2 <= quality_coherence_exponent_s1;
  end

  // Stage 3

  // The partial squares are signed, and the squares come out positive.
  wire [SQUARE_W-1:0] quality_x_low_wide_s2 = {
    {(SQUARE_W - PARTIAL_W) {quality_x_low_s2[PARTIAL_W-1]}}, quality_x_low_s2
  };
  wire [SQUARE_W-1:0] quality_y_low_wide_s2 = {
    {(SQUARE_W - PARTIAL_W) {quality_y_low_s2[PARTIAL_W-1]}}, quality_y_low_s2
  };

  always @(posedge clk) begin
    quality_x_square_s3 <= {quality_x_high_s2, {HALF_W{1'b0}}} + quality_x_low_wide_s2;
    quality_y_square_s3 <= {quality_y_high_s2, {HALF_W{1'b0}}} + quality_y_low_wide_s2;
    quality_e_product_s3 <= {quality_e_high_s2, {HALF_W{1'b0}}} +
        {{(SQUARE_W - PARTIAL_W) {1'b0}}, quality_e_low_s2};
    quality_coherence_exponent_s3 <= quality_coherence_exponent_s2;
  end

  // Stages 4 and 5

  // We add x^2 + y^2 one half a cycle, because the whole 32-bit carry chain
  // left no margin at the slow corner. The sum stays modulo 2^32.
  wire [HALF_SQUARE_W-1:0] quality_sum_carry_s4 = {
    {(HALF_SQUARE_W - 1) {1'b0}}, quality_sum_low_s4[HALF_SQUARE_W]
  };

  always @(posedge clk) begin
    quality_sum_low_s4 <= {1'b0, quality_x_square_s3[HALF_SQUARE_W-1:0]} +
        {1'b0, quality_y_square_s3[HALF_SQUARE_W-1:0]};
    quality_x_square_high_s4 <= quality_x_square_s3[SQUARE_W-1:HALF_SQUARE_W];
    quality_y_square_high_s4 <= quality_y_square_s3[SQUARE_W-1:HALF_SQUARE_W];
    quality_e_product_s4 <= quality_e_product_s3;
    quality_coherence_exponent_s4 <= quality_coherence_exponent_s3;

    quality_square_sum_s5 <= {
      quality_x_square_high_s4 + quality_y_square_high_s4 + quality_sum_carry_s4,
      quality_sum_low_s4[HALF_SQUARE_W-1:0]
    };
    quality_e_product_s5 <= quality_e_product_s4;
    quality_coherence_exponent_s5 <= quality_coherence_exponent_s4;
  end

  // Stage 6

  wire quality_coherence_left_s5 = !quality_coherence_exponent_s5[AOA_EXPONENT_W-1];
  wire [AOA_EXPONENT_W-1:0] quality_coherence_amount_s5 = quality_coherence_left_s5 ? quality_coherence_exponent_s5 :
      -quality_coherence_exponent_s5;
  wire [NUM_W-1:0] quality_square_wide_s5 = {{(NUM_W - SQUARE_W) {1'b0}}, quality_square_sum_s5};
  wire quality_coherence_large_s5 = quality_coherence_left_s5 &&
      (quality_coherence_exponent_s5 >= AOA_COHERENCE_SAT_EXP[AOA_EXPONENT_W-1:0]);

  always @(posedge clk) begin
    quality_coherence_dividend_s6 <= quality_coherence_left_s5 ? (quality_square_wide_s5 << quality_coherence_amount_s5) :
        (quality_square_wide_s5 >> quality_coherence_amount_s5);
    quality_coherence_divisor_s6 <= quality_e_product_s5;
    quality_coherence_zero_s6 <= (quality_e_product_s5 == {SQUARE_W{1'b0}});
    quality_coherence_saturate_s6 <= quality_coherence_large_s5 && (quality_square_sum_s5 != {SQUARE_W{1'b0}});
  end

endmodule
