// ADC capture and DC removal.
// We register the ADC pair with invalid pairs zeroed, keep a leaky-integrator
// DC estimate for I and one for Q, and subtract the rounded estimate from both
// lanes. The corrected pair comes out in Q9.2 two cycles after the port.

module sfu_fe_dc (
    clk,
    rst_n,
    adc_valid,
    adc_i0,
    adc_q0,
    adc_i1,
    adc_q1,
    cfg_dc_shift,
    acq_dc_freeze,
    fe_valid_s2,
    fe_i0_s2,
    fe_q0_s2,
    fe_i1_s2,
    fe_q1_s2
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

  // control
  input wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  input wire acq_dc_freeze;

  // corrected pair
  output reg fe_valid_s2;
  output reg [FE_CORR_W-1:0] fe_i0_s2;
  output reg [FE_CORR_W-1:0] fe_q0_s2;
  output reg [FE_CORR_W-1:0] fe_i1_s2;
  output reg [FE_CORR_W-1:0] fe_q1_s2;

  localparam [DC_SHIFT_W-1:0] DC_BYPASS = {DC_SHIFT_W{1'b0}};
  localparam DC_ROUND_SHIFT = FE_DC_FRAC_W - FE_CORR_FRAC_W;
  localparam DC_SHIFTS = 1 << DC_SHIFT_W;

  // capture
  reg fe_valid_s1;
  reg [ADC_W-1:0] fe_i0_s1;
  reg [ADC_W-1:0] fe_q0_s1;
  reg [ADC_W-1:0] fe_i1_s1;
  reg [ADC_W-1:0] fe_q1_s1;

  // estimate loop
  reg signed [FE_DC_W-1:0] fe_dc_mean_i_s2;
  reg signed [FE_DC_W-1:0] fe_dc_mean_q_s2;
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

endmodule
