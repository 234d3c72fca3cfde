// Sample front end and system timebase.
// We register the ADC pair, subtract a leaky-integrator DC estimate per
// component, apply the host gain with rounding and saturation, and hand the
// pair to the derotator, which removes the carrier offset. The system time
// counts in 1/64-sample units, and we carry each pair's port time down the
// pipeline so that fe_time stays exact across a timebase load.

// FFT_N is taken only so that every unit has the same size parameter.
// verilator lint_off UNUSEDPARAM
module sfu_fe #(
    parameter FFT_N = 1024
) (
    // verilator lint_on UNUSEDPARAM
    clk,
    rst_n,
    adc_valid,
    adc_i0,
    adc_q0,
    adc_i1,
    adc_q1,
    cfg_dc_shift,
    cfg_gain,
    acq_dc_freeze,
    acq_nco_clear,
    acq_nco_add,
    acq_nco_step,
    host_tb_load,
    host_tb_load_value,
    fe_valid,
    fe_i0,
    fe_q0,
    fe_i1,
    fe_q1,
    fe_time,
    fe_nco_word,
    sys_time
);

  // The shared constants serve every unit, so most are unused here.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fe.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // ADC
  input wire adc_valid;
  input wire [ADC_W-1:0] adc_i0;
  input wire [ADC_W-1:0] adc_q0;
  input wire [ADC_W-1:0] adc_i1;
  input wire [ADC_W-1:0] adc_q1;

  // configuration
  input wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  input wire [GAIN_W-1:0] cfg_gain;

  // acquisition control
  input wire acq_dc_freeze;
  input wire acq_nco_clear;
  input wire acq_nco_add;
  input wire [NCO_W-1:0] acq_nco_step;

  // timebase load
  input wire host_tb_load;
  input wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  // samples to acquisition
  output wire fe_valid;
  output wire [SAMPLE_W-1:0] fe_i0;
  output wire [SAMPLE_W-1:0] fe_q0;
  output wire [SAMPLE_W-1:0] fe_i1;
  output wire [SAMPLE_W-1:0] fe_q1;
  output wire [TIME_W-1:0] fe_time;
  output wire [NCO_W-1:0] fe_nco_word;
  output wire [TIME_W-1:0] sys_time;

  localparam TIME_LOW_W = 16;
  localparam TIME_HIGH_W = TIME_CYCLE_W - TIME_LOW_W;
  localparam [DC_SHIFT_W-1:0] DC_BYPASS = {DC_SHIFT_W{1'b0}};
  localparam [FE_GAIN_SUM_W-1:0] GAIN_ROUND = 1 << (FE_GAIN_SHIFT - 1);
  localparam SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam LATENCY_TAIL = FE_LATENCY - 4;
  localparam DC_ROUND_SHIFT = FE_DC_FRAC_W - FE_CORR_FRAC_W;
  localparam GAIN_EXTEND_W = FE_GAIN_SUM_W - FE_GAIN_PROD_W;
  localparam COMPONENTS = 4;
  localparam DC_SHIFTS = 1 << DC_SHIFT_W;

  // timebase
  reg [TIME_LOW_W-1:0] fe_time_low;
  reg [TIME_HIGH_W-1:0] fe_time_high;
  wire [TIME_CYCLE_W-1:0] fe_time_cycle;

  // capture
  reg fe_valid_s1;
  reg [ADC_W-1:0] fe_i0_s1;
  reg [ADC_W-1:0] fe_q0_s1;
  reg [ADC_W-1:0] fe_i1_s1;
  reg [ADC_W-1:0] fe_q1_s1;

  // DC removal
  reg fe_valid_s2;
  reg signed [FE_DC_W-1:0] fe_dc_mean_i_s2;
  reg signed [FE_DC_W-1:0] fe_dc_mean_q_s2;
  reg [FE_CORR_W-1:0] fe_i0_s2;
  reg [FE_CORR_W-1:0] fe_q0_s2;
  reg [FE_CORR_W-1:0] fe_i1_s2;
  reg [FE_CORR_W-1:0] fe_q1_s2;
  reg signed [FE_DC_W-1:0] fe_dc_estimate_i;
  reg signed [FE_DC_W-1:0] fe_dc_estimate_q;
  reg [FE_CORR_W-1:0] fe_dc_offset_i;
  reg [FE_CORR_W-1:0] fe_dc_offset_q;
  reg [3:0] fe_dc_coarse;
  reg [3:0] fe_dc_fine;
  reg [DC_SHIFTS-1:0] fe_dc_select;
  reg fe_dc_bypass;
  wire fe_dc_update;
  wire [FE_PAIR_W-1:0] fe_pair_i_s1;
  wire [FE_PAIR_W-1:0] fe_pair_q_s1;
  wire signed [FE_DC_W-1:0] fe_dc_mean_i_s1;
  wire signed [FE_DC_W-1:0] fe_dc_mean_q_s1;
  wire signed [FE_DC_W-1:0] fe_dc_next_i;
  wire signed [FE_DC_W-1:0] fe_dc_next_q;
  wire [FE_CORR_W-1:0] fe_dc_rounded_i;
  wire [FE_CORR_W-1:0] fe_dc_rounded_q;

  // gain
  reg fe_valid_s3;
  reg fe_valid_s4;
  reg [COMPONENTS*FE_GAIN_PROD_W-1:0] fe_gain_low_s3;
  reg [COMPONENTS*FE_GAIN_PROD_W-1:0] fe_gain_high_s3;
  reg [COMPONENTS*SAMPLE_W-1:0] fe_gained_s4;
  wire [COMPONENTS*FE_CORR_W-1:0] fe_corrected_s2;

  // derotator and output
  reg [LATENCY_TAIL-1:0] fe_valid_tail;
  wire [COMPONENTS*SAMPLE_W-1:0] fe_rotated_s7;

  // time of each pair, bits 39:7 only
  reg [FE_LATENCY*TIME_CYCLE_W-1:0] fe_time_pipe;

  function [SAMPLE_W-1:0] saturate_gain;
    input [FE_GAIN_SUM_W-1:0] value;
    reg signed [FE_GAIN_SUM_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> FE_GAIN_SHIFT;
      if (shifted > SAMPLE_MAX) saturate_gain = SAMPLE_MAX[SAMPLE_W-1:0];
      else if (shifted < SAMPLE_MIN) saturate_gain = SAMPLE_MIN[SAMPLE_W-1:0];
      else saturate_gain = shifted[SAMPLE_W-1:0];
    end
  endfunction

  // arithmetic shift right by one-hot selects
  function [FE_DC_W-1:0] dc_shift;
    input [FE_DC_W-1:0] value;
    input [3:0] coarse;
    input [3:0] fine;
    reg signed [FE_DC_W-1:0] by_four;
    reg signed [FE_DC_W-1:0] moved;
    integer step;
    begin
      by_four  = {FE_DC_W{1'b0}};
      dc_shift = {FE_DC_W{1'b0}};
      for (step = 0; step < 4; step = step + 1) begin
        moved   = $signed(value) >>> (4 * step);
        by_four = by_four | ({FE_DC_W{coarse[step]}} & moved);
      end
      for (step = 0; step < 4; step = step + 1) begin
        moved    = by_four >>> step;
        dc_shift = dc_shift | ({FE_DC_W{fine[step]}} & moved);
      end
    end
  endfunction

  // arithmetic shift right by a one-hot select of every shift
  function [FE_DC_W-1:0] dc_shift_direct;
    input [FE_DC_W-1:0] value;
    input [DC_SHIFTS-1:0] select;
    reg signed [FE_DC_W-1:0] moved;
    integer step;
    begin
      dc_shift_direct = {FE_DC_W{1'b0}};
      for (step = 0; step < DC_SHIFTS; step = step + 1) begin
        moved = $signed(value) >>> step;
        dc_shift_direct = dc_shift_direct | ({FE_DC_W{select[step]}} & moved);
      end
    end
  endfunction

  // E - (E >>> k) + (M >>> k) for the DC loop
  // The three terms are reduced to two and added through a parallel prefix
  // carry network written out by hand. A plain add here is built as a ripple
  // over all 28 bits, which does not fit the cycle behind the shifter.
  function [FE_DC_W-1:0] dc_step;
    input [FE_DC_W-1:0] estimate;
    input [FE_DC_W-1:0] shifted;
    input [FE_DC_W-1:0] mean;
    reg [FE_DC_W-1:0] negated;
    reg [FE_DC_W-1:0] partial;
    reg [FE_DC_W-1:0] carries;
    reg [FE_DC_W-1:0] generate_bits;
    reg [FE_DC_W-1:0] propagate_bits;
    reg [FE_DC_W-1:0] group_generate;
    reg [FE_DC_W-1:0] group_propagate;
    reg [FE_DC_W-1:0] next_generate;
    reg [FE_DC_W-1:0] next_propagate;
    integer span;
    integer bit_index;
    begin
      negated = ~shifted;
      partial = estimate ^ negated ^ mean;
      carries = {
        (estimate[FE_DC_W-2:0] & negated[FE_DC_W-2:0]) |
          (estimate[FE_DC_W-2:0] & mean[FE_DC_W-2:0]) |
          (negated[FE_DC_W-2:0] & mean[FE_DC_W-2:0]),
        1'b1
      };
      generate_bits = partial & carries;
      propagate_bits = partial ^ carries;
      group_generate = generate_bits;
      group_propagate = propagate_bits;
      for (span = 1; span < FE_DC_W; span = span * 2) begin
        next_generate  = group_generate;
        next_propagate = group_propagate;
        for (bit_index = span; bit_index < FE_DC_W; bit_index = bit_index + 1) begin
          next_generate[bit_index] = group_generate[bit_index] |
              (group_propagate[bit_index] & group_generate[bit_index-span]);
          next_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
        end
        group_generate  = next_generate;
        group_propagate = next_propagate;
      end
      dc_step = propagate_bits ^ {group_generate[FE_DC_W-2:0], 1'b0};
    end
  endfunction

  // system time counter
  // We split the 33-bit cycle count in two so that no carry chain is
  // longer than 17 bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_time_low  <= {TIME_LOW_W{1'b0}};
      fe_time_high <= {TIME_HIGH_W{1'b0}};
    end else if (host_tb_load) begin
      fe_time_low  <= host_tb_load_value[TIME_LOW_W-1:0];
      fe_time_high <= host_tb_load_value[TIME_CYCLE_W-1:TIME_LOW_W];
    end else begin
      fe_time_low <= fe_time_low + 1'b1;
      if (&fe_time_low) fe_time_high <= fe_time_high + 1'b1;
    end
  end

  assign fe_time_cycle = {fe_time_high, fe_time_low};
  assign sys_time = {fe_time_cycle, {TIME_CYCLE_LSB{1'b0}}};

  // ADC capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s1 <= 1'b0;
      fe_i0_s1 <= {ADC_W{1'b0}};
      fe_q0_s1 <= {ADC_W{1'b0}};
      fe_i1_s1 <= {ADC_W{1'b0}};
      fe_q1_s1 <= {ADC_W{1'b0}};
    end else begin
      fe_valid_s1 <= adc_valid;
      fe_i0_s1 <= adc_valid ? adc_i0 : {ADC_W{1'b0}};
      fe_q0_s1 <= adc_valid ? adc_q0 : {ADC_W{1'b0}};
      fe_i1_s1 <= adc_valid ? adc_i1 : {ADC_W{1'b0}};
      fe_q1_s1 <= adc_valid ? adc_q1 : {ADC_W{1'b0}};
    end
  end

  // DC time constant
  // The shift steers the barrel shifters inside the estimate loops, so it is
  // registered as one-hot selects. The I loop takes a shift by 0, 4, 8 or 12
  // and a shift by 0 to 3, the Q loop one select for each of the 16 shifts.
  // With the same selects in both loops synthesis merges the two sets of
  // registers, and their doubled load then decides the loop timing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_coarse <= 4'b0001;
      fe_dc_fine   <= 4'b0001;
      fe_dc_select <= {{(DC_SHIFTS - 1) {1'b0}}, 1'b1};
      fe_dc_bypass <= 1'b1;
    end else begin
      fe_dc_coarse <= 4'b0001 << cfg_dc_shift[3:2];
      fe_dc_fine   <= 4'b0001 << cfg_dc_shift[1:0];
      fe_dc_select <= {{(DC_SHIFTS - 1) {1'b0}}, 1'b1} << cfg_dc_shift;
      fe_dc_bypass <= (cfg_dc_shift == DC_BYPASS);
    end
  end

  assign fe_dc_update = fe_valid_s2 && !acq_dc_freeze;

  // pair mean, shifted a cycle ahead of the loop
  assign fe_pair_i_s1 = {fe_i0_s1[ADC_W-1], fe_i0_s1} + {fe_i1_s1[ADC_W-1], fe_i1_s1};
  assign fe_pair_q_s1 = {fe_q0_s1[ADC_W-1], fe_q0_s1} + {fe_q1_s1[ADC_W-1], fe_q1_s1};
  assign fe_dc_mean_i_s1 = {fe_pair_i_s1, {(FE_DC_FRAC_W - 1) {1'b0}}};
  assign fe_dc_mean_q_s1 = {fe_pair_q_s1, {(FE_DC_FRAC_W - 1) {1'b0}}};

  // DC estimate update
  // The Q8.20 estimate E moves by 2^-k of the error with every valid pair,
  // written as E - (E >>> k) + (M >>> k) so that the loop is one three-input
  // add.
  assign fe_dc_next_i = dc_step(
      fe_dc_estimate_i, dc_shift(fe_dc_estimate_i, fe_dc_coarse, fe_dc_fine), fe_dc_mean_i_s2
  );
  assign fe_dc_next_q = dc_step(
      fe_dc_estimate_q, dc_shift_direct(fe_dc_estimate_q, fe_dc_select), fe_dc_mean_q_s2
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_estimate_i <= {FE_DC_W{1'b0}};
      fe_dc_estimate_q <= {FE_DC_W{1'b0}};
    end else if (fe_dc_bypass) begin
      fe_dc_estimate_i <= {FE_DC_W{1'b0}};
      fe_dc_estimate_q <= {FE_DC_W{1'b0}};
    end else if (fe_dc_update) begin
      fe_dc_estimate_i <= fe_dc_next_i;
      fe_dc_estimate_q <= fe_dc_next_q;
    end
  end

  // offset rounded to Q8.2
  assign fe_dc_rounded_i = {fe_dc_estimate_i[FE_DC_W-1], fe_dc_estimate_i[FE_DC_W-1:DC_ROUND_SHIFT]} +
      {{(FE_CORR_W - 1) {1'b0}}, fe_dc_estimate_i[DC_ROUND_SHIFT-1]};
  assign fe_dc_rounded_q = {fe_dc_estimate_q[FE_DC_W-1], fe_dc_estimate_q[FE_DC_W-1:DC_ROUND_SHIFT]} +
      {{(FE_CORR_W - 1) {1'b0}}, fe_dc_estimate_q[DC_ROUND_SHIFT-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_offset_i <= {FE_CORR_W{1'b0}};
      fe_dc_offset_q <= {FE_CORR_W{1'b0}};
    end else if (fe_dc_bypass) begin
      fe_dc_offset_i <= {FE_CORR_W{1'b0}};
      fe_dc_offset_q <= {FE_CORR_W{1'b0}};
    end else begin
      fe_dc_offset_i <= fe_dc_rounded_i;
      fe_dc_offset_q <= fe_dc_rounded_q;
    end
  end

  // DC subtraction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s2 <= 1'b0;
      fe_dc_mean_i_s2 <= {FE_DC_W{1'b0}};
      fe_dc_mean_q_s2 <= {FE_DC_W{1'b0}};
      fe_i0_s2 <= {FE_CORR_W{1'b0}};
      fe_q0_s2 <= {FE_CORR_W{1'b0}};
      fe_i1_s2 <= {FE_CORR_W{1'b0}};
      fe_q1_s2 <= {FE_CORR_W{1'b0}};
    end else begin
      fe_valid_s2 <= fe_valid_s1;
      fe_dc_mean_i_s2 <= fe_dc_mean_i_s1 >>> cfg_dc_shift;
      fe_dc_mean_q_s2 <= fe_dc_mean_q_s1 >>> cfg_dc_shift;
      if (fe_valid_s1) begin
        fe_i0_s2 <= {fe_i0_s1[ADC_W-1], fe_i0_s1, {FE_CORR_FRAC_W{1'b0}}} - fe_dc_offset_i;
        fe_q0_s2 <= {fe_q0_s1[ADC_W-1], fe_q0_s1, {FE_CORR_FRAC_W{1'b0}}} - fe_dc_offset_q;
        fe_i1_s2 <= {fe_i1_s1[ADC_W-1], fe_i1_s1, {FE_CORR_FRAC_W{1'b0}}} - fe_dc_offset_i;
        fe_q1_s2 <= {fe_q1_s1[ADC_W-1], fe_q1_s1, {FE_CORR_FRAC_W{1'b0}}} - fe_dc_offset_q;
      end else begin
        fe_i0_s2 <= {FE_CORR_W{1'b0}};
        fe_q0_s2 <= {FE_CORR_W{1'b0}};
        fe_i1_s2 <= {FE_CORR_W{1'b0}};
        fe_q1_s2 <= {FE_CORR_W{1'b0}};
      end
    end
  end

  assign fe_corrected_s2 = {fe_q1_s2, fe_i1_s2, fe_q0_s2, fe_i0_s2};

  // gain setting
  // We copy the host's gain next to the multipliers. The copy lags by one
  // cycle, and a change of gain is never exact on its first samples anyway.
  reg [GAIN_W-1:0] fe_gain_setting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_gain_setting <= {GAIN_W{1'b0}};
    else fe_gain_setting <= cfg_gain;
  end

  // gain partial products
  genvar component;
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_gain
      wire signed [FE_CORR_W-1:0] fe_corrected;
      wire signed [FE_GAIN_PART_W:0] fe_gain_low;
      wire signed [FE_GAIN_PART_W:0] fe_gain_high;
      wire signed [FE_GAIN_PROD_W-1:0] fe_product_low;
      wire signed [FE_GAIN_PROD_W-1:0] fe_product_high;
      wire [FE_GAIN_PROD_W-1:0] fe_stored_low;
      wire [FE_GAIN_PROD_W-1:0] fe_stored_high;
      wire [FE_GAIN_SUM_W-1:0] fe_sum;

      assign fe_corrected = fe_corrected_s2[component*FE_CORR_W+:FE_CORR_W];
      assign fe_gain_low = {1'b0, fe_gain_setting[FE_GAIN_PART_W-1:0]};
      assign fe_gain_high = {1'b0, fe_gain_setting[GAIN_W-1:FE_GAIN_PART_W]};
      assign fe_product_low = fe_corrected * fe_gain_low;
      assign fe_product_high = fe_corrected * fe_gain_high;

      // round half up, then saturate
      assign fe_stored_low = fe_gain_low_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W];
      assign fe_stored_high = fe_gain_high_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W];
      assign fe_sum = {fe_stored_high, {FE_GAIN_PART_W{1'b0}}} +
          {{GAIN_EXTEND_W{fe_stored_low[FE_GAIN_PROD_W-1]}}, fe_stored_low} + GAIN_ROUND;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_gain_low_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W] <= {FE_GAIN_PROD_W{1'b0}};
          fe_gain_high_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W] <= {FE_GAIN_PROD_W{1'b0}};
          fe_gained_s4[component*SAMPLE_W+:SAMPLE_W] <= {SAMPLE_W{1'b0}};
        end else begin
          fe_gain_low_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W] <= fe_product_low;
          fe_gain_high_s3[component*FE_GAIN_PROD_W+:FE_GAIN_PROD_W] <= fe_product_high;
          fe_gained_s4[component*SAMPLE_W+:SAMPLE_W] <= saturate_gain(fe_sum);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s3 <= 1'b0;
      fe_valid_s4 <= 1'b0;
    end else begin
      fe_valid_s3 <= fe_valid_s2;
      fe_valid_s4 <= fe_valid_s3;
    end
  end

  // carrier derotator
  sfu_fe_derotator u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .acq_nco_clear(acq_nco_clear),
      .acq_nco_add(acq_nco_add),
      .acq_nco_step(acq_nco_step),
      .fe_nco_word(fe_nco_word),
      .fe_i0_s4(fe_gained_s4[0*SAMPLE_W+:SAMPLE_W]),
      .fe_q0_s4(fe_gained_s4[1*SAMPLE_W+:SAMPLE_W]),
      .fe_i1_s4(fe_gained_s4[2*SAMPLE_W+:SAMPLE_W]),
      .fe_q1_s4(fe_gained_s4[3*SAMPLE_W+:SAMPLE_W]),
      .fe_i0_s7(fe_rotated_s7[0*SAMPLE_W+:SAMPLE_W]),
      .fe_q0_s7(fe_rotated_s7[1*SAMPLE_W+:SAMPLE_W]),
      .fe_i1_s7(fe_rotated_s7[2*SAMPLE_W+:SAMPLE_W]),
      .fe_q1_s7(fe_rotated_s7[3*SAMPLE_W+:SAMPLE_W])
  );

  // valid through the derotator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_valid_tail <= {LATENCY_TAIL{1'b0}};
    else fe_valid_tail <= {fe_valid_tail[LATENCY_TAIL-2:0], fe_valid_s4};
  end

  // port time of each pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_time_pipe <= {(FE_LATENCY * TIME_CYCLE_W) {1'b0}};
    else fe_time_pipe <= {fe_time_pipe[(FE_LATENCY-1)*TIME_CYCLE_W-1:0], fe_time_cycle};
  end

  assign fe_valid = fe_valid_tail[LATENCY_TAIL-1];
  assign fe_i0 = fe_rotated_s7[0*SAMPLE_W+:SAMPLE_W];
  assign fe_q0 = fe_rotated_s7[1*SAMPLE_W+:SAMPLE_W];
  assign fe_i1 = fe_rotated_s7[2*SAMPLE_W+:SAMPLE_W];
  assign fe_q1 = fe_rotated_s7[3*SAMPLE_W+:SAMPLE_W];
  assign fe_time = {
    fe_time_pipe[(FE_LATENCY-1)*TIME_CYCLE_W+:TIME_CYCLE_W], {TIME_CYCLE_LSB{1'b0}}
  };

endmodule
