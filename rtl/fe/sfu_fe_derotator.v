// Carrier derotator with its NCO.
// We keep a phase and a frequency word in turns, round the phase of each lane
// to ten bits and look up sine and cosine in a quarter-wave table. Each pair
// is multiplied by exp(-j*phase) with every real multiply split over two
// stages by three coefficient parts, and the result is rounded and saturated.

module sfu_fe_derotator (
    clk,
    rst_n,
    acq_nco_clear,
    acq_nco_add,
    acq_nco_step,
    fe_nco_word,
    fe_i0_s4,
    fe_q0_s4,
    fe_i1_s4,
    fe_q1_s4,
    fe_i0_s7,
    fe_q0_s7,
    fe_i1_s7,
    fe_q1_s7
);

  // The shared constants serve every unit, so most are unused here.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fe.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // NCO control
  input wire acq_nco_clear;
  input wire acq_nco_add;
  input wire [NCO_W-1:0] acq_nco_step;
  output reg [NCO_W-1:0] fe_nco_word;

  // samples after gain
  input wire [SAMPLE_W-1:0] fe_i0_s4;
  input wire [SAMPLE_W-1:0] fe_q0_s4;
  input wire [SAMPLE_W-1:0] fe_i1_s4;
  input wire [SAMPLE_W-1:0] fe_q1_s4;

  // derotated samples
  output wire [SAMPLE_W-1:0] fe_i0_s7;
  output wire [SAMPLE_W-1:0] fe_q0_s7;
  output wire [SAMPLE_W-1:0] fe_i1_s7;
  output wire [SAMPLE_W-1:0] fe_q1_s7;

  localparam LANES = 2;
  localparam ANGLE_SHIFT = NCO_W - FE_ANGLE_W;
  localparam [FE_ROM_ADDR_W-1:0] QUARTER = 1 << FE_ROM_INDEX_W;
  localparam [FE_ROT_SUM_W-1:0] ROT_ROUND = 1 << (FE_COEF_FRAC_W - 1);
  localparam MID_SHIFT = FE_COEF_LO_W;
  localparam HIGH_SHIFT = FE_COEF_LO_W + FE_COEF_MID_W;
  localparam SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // quadrants of the rounded angle
  localparam [1:0] QUADRANT_0 = 2'd0;
  localparam [1:0] QUADRANT_1 = 2'd1;
  localparam [1:0] QUADRANT_2 = 2'd2;

  reg [NCO_W-1:0] fe_nco_phase;
  wire [LANES*2*SAMPLE_W-1:0] fe_sample_s4;
  wire [LANES*2*SAMPLE_W-1:0] fe_sample_s7;

  function [SAMPLE_W-1:0] saturate_rotation;
    input [FE_ROT_SUM_W-1:0] value;
    reg signed [FE_ROT_SUM_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> FE_COEF_FRAC_W;
      if (shifted > SAMPLE_MAX) saturate_rotation = SAMPLE_MAX[SAMPLE_W-1:0];
      else if (shifted < SAMPLE_MIN) saturate_rotation = SAMPLE_MIN[SAMPLE_W-1:0];
      else saturate_rotation = shifted[SAMPLE_W-1:0];
    end
  endfunction

  // NCO word and phase add
  // Synthesis builds a plain add as a ripple, so the carries of these 28-bit
  // loops go through a prefix network written out by hand.
  function [NCO_W-1:0] nco_sum;
    input [NCO_W-1:0] a;
    input [NCO_W-1:0] b;
    reg [NCO_W-1:0] generate_bits;
    reg [NCO_W-1:0] propagate_bits;
    reg [NCO_W-1:0] next_generate;
    reg [NCO_W-1:0] next_propagate;
    integer span;
    integer index;
    begin
      generate_bits  = a & b;
      propagate_bits = a ^ b;
      for (span = 1; span < NCO_W; span = span * 2) begin
        next_generate  = generate_bits;
        next_propagate = propagate_bits;
        for (index = span; index < NCO_W; index = index + 1) begin
          next_generate[index] = generate_bits[index] |
              (propagate_bits[index] & generate_bits[index-span]);
          next_propagate[index] = propagate_bits[index] & propagate_bits[index-span];
        end
        generate_bits  = next_generate;
        propagate_bits = next_propagate;
      end
      nco_sum = a ^ b ^ {generate_bits[NCO_W-2:0], 1'b0};
    end
  endfunction

  // product from its three coefficient parts
  function [FE_ROT_SUM_W-1:0] join_parts;
    input [FE_ROT_PROD_W-1:0] high;
    input [FE_ROT_PROD_W-1:0] mid;
    input [FE_ROT_PROD_W-1:0] low;
    reg [FE_ROT_SUM_W-1:0] high_ext;
    reg [FE_ROT_SUM_W-1:0] mid_ext;
    reg [FE_ROT_SUM_W-1:0] low_ext;
    begin
      high_ext = {{(FE_ROT_SUM_W - FE_ROT_PROD_W) {high[FE_ROT_PROD_W-1]}}, high};
      mid_ext = {{(FE_ROT_SUM_W - FE_ROT_PROD_W) {mid[FE_ROT_PROD_W-1]}}, mid};
      low_ext = {{(FE_ROT_SUM_W - FE_ROT_PROD_W) {low[FE_ROT_PROD_W-1]}}, low};
      join_parts = (high_ext << HIGH_SHIFT) + (mid_ext << MID_SHIFT) + low_ext;
    end
  endfunction

  // frequency word and phase
  // A clear wins over an add in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_nco_word  <= {NCO_W{1'b0}};
      fe_nco_phase <= {NCO_W{1'b0}};
    end else if (acq_nco_clear) begin
      fe_nco_word  <= {NCO_W{1'b0}};
      fe_nco_phase <= {NCO_W{1'b0}};
    end else begin
      if (acq_nco_add) fe_nco_word <= nco_sum(fe_nco_word, acq_nco_step);
      fe_nco_phase <= nco_sum(fe_nco_phase, {fe_nco_word[NCO_W-2:0], 1'b0});
    end
  end

  assign fe_sample_s4 = {fe_q1_s4, fe_i1_s4, fe_q0_s4, fe_i0_s4};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // angle, table, coefficient
      // Only the top bits of the lane phase are used.
      // verilator lint_off UNUSEDSIGNAL
      wire [NCO_W-1:0] fe_lane_phase;
      // verilator lint_on UNUSEDSIGNAL
      reg [FE_ANGLE_W-1:0] fe_angle_s2;
      wire [1:0] fe_quadrant;
      wire [FE_ROM_ADDR_W-1:0] fe_sine_addr;
      wire [FE_ROM_ADDR_W-1:0] fe_cosine_addr;
      wire [FE_ROM_VALUE_W-1:0] fe_sine_value;
      wire [FE_ROM_VALUE_W-1:0] fe_cosine_value;
      reg [1:0] fe_quadrant_s3;
      reg [FE_COEF_W-1:0] fe_sine_s3;
      reg [FE_COEF_W-1:0] fe_cosine_s3;
      reg [FE_COEF_W-1:0] fe_coef_cos_s4;
      reg [FE_COEF_W-1:0] fe_coef_sin_s4;

      // products and sums
      wire signed [SAMPLE_W-1:0] fe_sample_i;
      wire signed [SAMPLE_W-1:0] fe_sample_q;
      wire signed [FE_COEF_LO_W:0] fe_cos_low;
      wire signed [FE_COEF_MID_W:0] fe_cos_mid;
      wire signed [FE_COEF_HI_W-1:0] fe_cos_high;
      wire signed [FE_COEF_LO_W:0] fe_sin_low;
      wire signed [FE_COEF_MID_W:0] fe_sin_mid;
      wire signed [FE_COEF_HI_W-1:0] fe_sin_high;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_cos_low_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_cos_mid_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_cos_high_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_sin_low_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_sin_mid_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_sin_high_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_cos_low_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_cos_mid_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_q_cos_high_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_sin_low_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_sin_mid_s5;
      reg signed [FE_ROT_PROD_W-1:0] fe_i_sin_high_s5;
      reg [FE_ROT_SUM_W-1:0] fe_real_s6;
      reg [FE_ROT_SUM_W-1:0] fe_imag_s6;
      reg [SAMPLE_W-1:0] fe_real_s7;
      reg [SAMPLE_W-1:0] fe_imag_s7;
      wire [FE_ROT_SUM_W-1:0] fe_i_cos;
      wire [FE_ROT_SUM_W-1:0] fe_q_sin;
      wire [FE_ROT_SUM_W-1:0] fe_q_cos;
      wire [FE_ROT_SUM_W-1:0] fe_i_sin;
      wire [FE_ROT_SUM_W-1:0] fe_real_sum;
      wire [FE_ROT_SUM_W-1:0] fe_imag_sum;

      // lane 1 is one sample, so one word, ahead of lane 0
      if (lane == 0) begin : g_phase_first
        assign fe_lane_phase = fe_nco_phase;
      end else begin : g_phase_second
        assign fe_lane_phase = fe_nco_phase + fe_nco_word;
      end

      // round the angle half up
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fe_angle_s2 <= {FE_ANGLE_W{1'b0}};
        else
          fe_angle_s2 <= fe_lane_phase[NCO_W-1:ANGLE_SHIFT] +
              {{(FE_ANGLE_W - 1) {1'b0}}, fe_lane_phase[ANGLE_SHIFT-1]};
      end

      // quarter-wave lookup
      assign fe_quadrant = fe_angle_s2[FE_ANGLE_W-1:FE_ROM_INDEX_W];
      assign fe_sine_addr = {1'b0, fe_angle_s2[FE_ROM_INDEX_W-1:0]};
      assign fe_cosine_addr = QUARTER - fe_sine_addr;

      sfu_fe_sine_rom u_sine_rom (
          .fe_rom_addr (fe_sine_addr),
          .fe_rom_value(fe_sine_value)
      );

      sfu_fe_sine_rom u_cosine_rom (
          .fe_rom_addr (fe_cosine_addr),
          .fe_rom_value(fe_cosine_value)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_quadrant_s3 <= 2'd0;
          fe_sine_s3 <= {FE_COEF_W{1'b0}};
          fe_cosine_s3 <= {FE_COEF_W{1'b0}};
        end else begin
          fe_quadrant_s3 <= fe_quadrant;
          fe_sine_s3 <= {1'b0, fe_sine_value};
          fe_cosine_s3 <= {1'b0, fe_cosine_value};
        end
      end

      // signs by quadrant
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_coef_cos_s4 <= {FE_COEF_W{1'b0}};
          fe_coef_sin_s4 <= {FE_COEF_W{1'b0}};
        end else begin
          case (fe_quadrant_s3)
            QUADRANT_0: begin
              fe_coef_cos_s4 <= fe_cosine_s3;
              fe_coef_sin_s4 <= fe_sine_s3;
            end
            QUADRANT_1: begin
              fe_coef_cos_s4 <= -fe_sine_s3;
              fe_coef_sin_s4 <= fe_cosine_s3;
            end
            QUADRANT_2: begin
              fe_coef_cos_s4 <= -fe_cosine_s3;
              fe_coef_sin_s4 <= -fe_sine_s3;
            end
            default: begin
              fe_coef_cos_s4 <= fe_sine_s3;
              fe_coef_sin_s4 <= -fe_cosine_s3;
            end
          endcase
        end
      end

      // partial products
      assign fe_sample_i = fe_sample_s4[(2*lane)*SAMPLE_W+:SAMPLE_W];
      assign fe_sample_q = fe_sample_s4[(2*lane+1)*SAMPLE_W+:SAMPLE_W];
      assign fe_cos_low  = {1'b0, fe_coef_cos_s4[FE_COEF_LO_W-1:0]};
      assign fe_cos_mid  = {1'b0, fe_coef_cos_s4[HIGH_SHIFT-1:MID_SHIFT]};
      assign fe_cos_high = fe_coef_cos_s4[FE_COEF_W-1:HIGH_SHIFT];
      assign fe_sin_low  = {1'b0, fe_coef_sin_s4[FE_COEF_LO_W-1:0]};
      assign fe_sin_mid  = {1'b0, fe_coef_sin_s4[HIGH_SHIFT-1:MID_SHIFT]};
      assign fe_sin_high = fe_coef_sin_s4[FE_COEF_W-1:HIGH_SHIFT];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_i_cos_low_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_i_cos_mid_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_i_cos_high_s5 <= {FE_ROT_PROD_W{1'b0}};
          fe_q_sin_low_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_q_sin_mid_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_q_sin_high_s5 <= {FE_ROT_PROD_W{1'b0}};
          fe_q_cos_low_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_q_cos_mid_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_q_cos_high_s5 <= {FE_ROT_PROD_W{1'b0}};
          fe_i_sin_low_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_i_sin_mid_s5  <= {FE_ROT_PROD_W{1'b0}};
          fe_i_sin_high_s5 <= {FE_ROT_PROD_W{1'b0}};
        end else begin
          fe_i_cos_low_s5  <= fe_sample_i * fe_cos_low;
          fe_i_cos_mid_s5  <= fe_sample_i * fe_cos_mid;
          fe_i_cos_high_s5 <= fe_sample_i * fe_cos_high;
          fe_q_sin_low_s5  <= fe_sample_q * fe_sin_low;
          fe_q_sin_mid_s5  <= fe_sample_q * fe_sin_mid;
          fe_q_sin_high_s5 <= fe_sample_q * fe_sin_high;
          fe_q_cos_low_s5  <= fe_sample_q * fe_cos_low;
          fe_q_cos_mid_s5  <= fe_sample_q * fe_cos_mid;
          fe_q_cos_high_s5 <= fe_sample_q * fe_cos_high;
          fe_i_sin_low_s5  <= fe_sample_i * fe_sin_low;
          fe_i_sin_mid_s5  <= fe_sample_i * fe_sin_mid;
          fe_i_sin_high_s5 <= fe_sample_i * fe_sin_high;
        end
      end

      // (I + jQ)(cos - j sin), rounded half up
      assign fe_i_cos = join_parts(fe_i_cos_high_s5, fe_i_cos_mid_s5, fe_i_cos_low_s5);
      assign fe_q_sin = join_parts(fe_q_sin_high_s5, fe_q_sin_mid_s5, fe_q_sin_low_s5);
      assign fe_q_cos = join_parts(fe_q_cos_high_s5, fe_q_cos_mid_s5, fe_q_cos_low_s5);
      assign fe_i_sin = join_parts(fe_i_sin_high_s5, fe_i_sin_mid_s5, fe_i_sin_low_s5);
      assign fe_real_sum = fe_i_cos + fe_q_sin + ROT_ROUND;
      assign fe_imag_sum = fe_q_cos - fe_i_sin + ROT_ROUND;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_real_s6 <= {FE_ROT_SUM_W{1'b0}};
          fe_imag_s6 <= {FE_ROT_SUM_W{1'b0}};
          fe_real_s7 <= {SAMPLE_W{1'b0}};
          fe_imag_s7 <= {SAMPLE_W{1'b0}};
        end else begin
          fe_real_s6 <= fe_real_sum;
          fe_imag_s6 <= fe_imag_sum;
          fe_real_s7 <= saturate_rotation(fe_real_s6);
          fe_imag_s7 <= saturate_rotation(fe_imag_s6);
        end
      end

      assign fe_sample_s7[(2*lane)*SAMPLE_W+:SAMPLE_W]   = fe_real_s7;
      assign fe_sample_s7[(2*lane+1)*SAMPLE_W+:SAMPLE_W] = fe_imag_s7;
    end
  endgenerate

  assign fe_i0_s7 = fe_sample_s7[0*SAMPLE_W+:SAMPLE_W];
  assign fe_q0_s7 = fe_sample_s7[1*SAMPLE_W+:SAMPLE_W];
  assign fe_i1_s7 = fe_sample_s7[2*SAMPLE_W+:SAMPLE_W];
  assign fe_q1_s7 = fe_sample_s7[3*SAMPLE_W+:SAMPLE_W];

endmodule
