// Sample front end and system timebase.
// The capture, the DC removal and the time counter are modules of their own,
// shared with the angle-of-arrival block. We apply the host gain to the
// corrected pair with rounding and saturation, hand it to the derotator, which
// removes the carrier offset, and carry each pair's port time down the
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

  localparam [FE_GAIN_SUM_W-1:0] GAIN_ROUND = 1 << (FE_GAIN_SHIFT - 1);
  localparam SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam LATENCY_TAIL = FE_LATENCY - 4;
  localparam GAIN_EXTEND_W = FE_GAIN_SUM_W - FE_GAIN_PROD_W;
  localparam COMPONENTS = 4;

  // timebase
  wire [TIME_CYCLE_W-1:0] fe_time_cycle;

  // DC removal
  wire fe_valid_s2;
  wire [FE_CORR_W-1:0] fe_i0_s2;
  wire [FE_CORR_W-1:0] fe_q0_s2;
  wire [FE_CORR_W-1:0] fe_i1_s2;
  wire [FE_CORR_W-1:0] fe_q1_s2;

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

  // system time
  sfu_fe_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .fe_time_cycle(fe_time_cycle),
      .sys_time(sys_time)
  );

  // capture and DC removal
  sfu_fe_dc u_dc (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_i0(adc_i0),
      .adc_q0(adc_q0),
      .adc_i1(adc_i1),
      .adc_q1(adc_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .acq_dc_freeze(acq_dc_freeze),
      .fe_valid_s2(fe_valid_s2),
      .fe_i0_s2(fe_i0_s2),
      .fe_q0_s2(fe_q0_s2),
      .fe_i1_s2(fe_i1_s2),
      .fe_q1_s2(fe_q1_s2)
  );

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
