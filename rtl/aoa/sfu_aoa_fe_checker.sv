// Angle-of-arrival front end assertions

module sfu_aoa_fe_checker (
    clk,
    rst_n,
    adc_a_valid,
    adc_a_i0,
    adc_a_q0,
    adc_a_i1,
    adc_a_q1,
    adc_b_valid,
    adc_b_i0,
    adc_b_q0,
    adc_b_i1,
    adc_b_q1,
    cfg_dc_shift,
    aoa_acq_dc_freeze,
    host_tb_load,
    host_tb_load_value,
    aoa_fe_a_i0,
    aoa_fe_a_q0,
    aoa_fe_a_i1,
    aoa_fe_a_q1,
    aoa_fe_b_i0,
    aoa_fe_b_q0,
    aoa_fe_b_i1,
    aoa_fe_b_q1,
    aoa_fe_time,
    sys_time
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire adc_a_valid;
  input wire [ADC_W-1:0] adc_a_i0;
  input wire [ADC_W-1:0] adc_a_q0;
  input wire [ADC_W-1:0] adc_a_i1;
  input wire [ADC_W-1:0] adc_a_q1;
  input wire adc_b_valid;
  input wire [ADC_W-1:0] adc_b_i0;
  input wire [ADC_W-1:0] adc_b_q0;
  input wire [ADC_W-1:0] adc_b_i1;
  input wire [ADC_W-1:0] adc_b_q1;
  input wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  input wire aoa_acq_dc_freeze;
  input wire host_tb_load;
  input wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i1;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q1;
  input wire [SAMPLE_W-1:0] aoa_fe_b_i0;
  input wire [SAMPLE_W-1:0] aoa_fe_b_q0;
  input wire [SAMPLE_W-1:0] aoa_fe_b_i1;
  input wire [SAMPLE_W-1:0] aoa_fe_b_q1;
  input wire [TIME_W-1:0] aoa_fe_time;
  input wire [TIME_W-1:0] sys_time;

  localparam LATENCY = 3;
  localparam WARMUP_W = 3;
  localparam PAIR_W = 1 + 4 * ADC_W;
  localparam SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // cycles since reset, saturating
  reg [WARMUP_W-1:0] aoa_fe_warmup;
  wire aoa_fe_settled;

  // inputs of the last cycles, newest at the bottom
  reg [TIME_W-1:0] aoa_fe_time_expected;
  reg [LATENCY*TIME_W-1:0] aoa_fe_time_history;
  reg [LATENCY*PAIR_W-1:0] aoa_fe_a_history;
  reg [LATENCY*PAIR_W-1:0] aoa_fe_b_history;
  reg [LATENCY:0] aoa_fe_bypass_history;

  // the pairs whose outputs are due now
  wire [PAIR_W-1:0] aoa_fe_a_port;
  wire [PAIR_W-1:0] aoa_fe_b_port;
  wire aoa_fe_bypassed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aoa_fe_warmup <= {WARMUP_W{1'b0}};
    else if (!aoa_fe_settled) aoa_fe_warmup <= aoa_fe_warmup + 1'b1;
  end

  assign aoa_fe_settled = (aoa_fe_warmup > LATENCY + 1);

  always @(posedge clk) begin
    if (host_tb_load) aoa_fe_time_expected <= {host_tb_load_value, {TIME_CYCLE_LSB{1'b0}}};
    else aoa_fe_time_expected <= sys_time + TIME_CYCLE_STEP;
    aoa_fe_time_history <= {aoa_fe_time_history[(LATENCY-1)*TIME_W-1:0], sys_time};
    aoa_fe_a_history <= {
      aoa_fe_a_history[(LATENCY-1)*PAIR_W-1:0], adc_a_valid, adc_a_q1, adc_a_i1, adc_a_q0, adc_a_i0
    };
    aoa_fe_b_history <= {
      aoa_fe_b_history[(LATENCY-1)*PAIR_W-1:0], adc_b_valid, adc_b_q1, adc_b_i1, adc_b_q0, adc_b_i0
    };
    aoa_fe_bypass_history <= {aoa_fe_bypass_history[LATENCY-1:0], cfg_dc_shift == 0};
  end

  assign aoa_fe_a_port   = aoa_fe_a_history[(LATENCY-1)*PAIR_W+:PAIR_W];
  assign aoa_fe_b_port   = aoa_fe_b_history[(LATENCY-1)*PAIR_W+:PAIR_W];

  // The offset is cleared with the time constant of the cycle before the
  // pair reached the port.
  assign aoa_fe_bypassed = aoa_fe_bypass_history[LATENCY];

  // a sample of the port in units of a quarter ADC step
  function automatic integer scaled(input [ADC_W-1:0] sample);
    scaled = 4 * $signed(sample);
  endfunction

  // output minus the scaled port sample, the offset that was taken off
  function automatic integer offset(input [SAMPLE_W-1:0] out, input [ADC_W-1:0] sample);
    offset = scaled(sample) - int'($signed(out));
  endfunction

  function automatic bit clipped(input [SAMPLE_W-1:0] out);
    clipped = ($signed(out) == SAMPLE_MAX) || ($signed(out) == SAMPLE_MIN);
  endfunction

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // timebase
  a_time_low_zero :
  assert property (aoa_fe_settled |-> sys_time[TIME_CYCLE_LSB-1:0] == 0);

  a_time_step_or_load :
  assert property (aoa_fe_settled |-> sys_time == aoa_fe_time_expected);

  a_pair_time :
  assert property (aoa_fe_settled |->
      aoa_fe_time == aoa_fe_time_history[(LATENCY-1)*TIME_W+:TIME_W]);

  // invalid pairs come out as zeros
  a_idle_zero_a :
  assert property (aoa_fe_settled && !aoa_fe_a_port[PAIR_W-1] |->
      {aoa_fe_a_i0, aoa_fe_a_q0, aoa_fe_a_i1, aoa_fe_a_q1} == 0);

  a_idle_zero_b :
  assert property (aoa_fe_settled && !aoa_fe_b_port[PAIR_W-1] |->
      {aoa_fe_b_i0, aoa_fe_b_q0, aoa_fe_b_i1, aoa_fe_b_q1} == 0);

  // with DC removal bypassed a pair is only scaled
  a_bypass_a :
  assert property (aoa_fe_settled && aoa_fe_bypassed && aoa_fe_a_port[PAIR_W-1] |-> offset(
      aoa_fe_a_i0, aoa_fe_a_port[0+:ADC_W]
  ) == 0 && offset(
      aoa_fe_a_q0, aoa_fe_a_port[ADC_W+:ADC_W]
  ) == 0 && offset(
      aoa_fe_a_i1, aoa_fe_a_port[2*ADC_W+:ADC_W]
  ) == 0 && offset(
      aoa_fe_a_q1, aoa_fe_a_port[3*ADC_W+:ADC_W]
  ) == 0);

  a_bypass_b :
  assert property (aoa_fe_settled && aoa_fe_bypassed && aoa_fe_b_port[PAIR_W-1] |-> offset(
      aoa_fe_b_i0, aoa_fe_b_port[0+:ADC_W]
  ) == 0 && offset(
      aoa_fe_b_q0, aoa_fe_b_port[ADC_W+:ADC_W]
  ) == 0 && offset(
      aoa_fe_b_i1, aoa_fe_b_port[2*ADC_W+:ADC_W]
  ) == 0 && offset(
      aoa_fe_b_q1, aoa_fe_b_port[3*ADC_W+:ADC_W]
  ) == 0);

  // both lanes of a pair lose the same offset unless one of them clips
  a_lane_offset_a :
  assert property (aoa_fe_settled && aoa_fe_a_port[PAIR_W-1] && !clipped(
      aoa_fe_a_i0
  ) && !clipped(
      aoa_fe_a_i1
  ) && !clipped(
      aoa_fe_a_q0
  ) && !clipped(
      aoa_fe_a_q1
  ) |-> offset(
      aoa_fe_a_i0, aoa_fe_a_port[0+:ADC_W]
  ) == offset(
      aoa_fe_a_i1, aoa_fe_a_port[2*ADC_W+:ADC_W]
  ) && offset(
      aoa_fe_a_q0, aoa_fe_a_port[ADC_W+:ADC_W]
  ) == offset(
      aoa_fe_a_q1, aoa_fe_a_port[3*ADC_W+:ADC_W]
  ));

  a_lane_offset_b :
  assert property (aoa_fe_settled && aoa_fe_b_port[PAIR_W-1] && !clipped(
      aoa_fe_b_i0
  ) && !clipped(
      aoa_fe_b_i1
  ) && !clipped(
      aoa_fe_b_q0
  ) && !clipped(
      aoa_fe_b_q1
  ) |-> offset(
      aoa_fe_b_i0, aoa_fe_b_port[0+:ADC_W]
  ) == offset(
      aoa_fe_b_i1, aoa_fe_b_port[2*ADC_W+:ADC_W]
  ) && offset(
      aoa_fe_b_q0, aoa_fe_b_port[ADC_W+:ADC_W]
  ) == offset(
      aoa_fe_b_q1, aoa_fe_b_port[3*ADC_W+:ADC_W]
  ));

  c_time_load :
  cover property (aoa_fe_settled && host_tb_load);

  c_freeze :
  cover property (aoa_fe_settled && aoa_acq_dc_freeze && aoa_fe_a_port[PAIR_W-1]);

  c_clip_high :
  cover property (aoa_fe_settled && $signed(aoa_fe_a_i0) == SAMPLE_MAX);

  c_clip_low :
  cover property (aoa_fe_settled && $signed(aoa_fe_b_q1) == SAMPLE_MIN);

endmodule

bind sfu_aoa_fe sfu_aoa_fe_checker u_sfu_aoa_fe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_a_valid(adc_a_valid),
    .adc_a_i0(adc_a_i0),
    .adc_a_q0(adc_a_q0),
    .adc_a_i1(adc_a_i1),
    .adc_a_q1(adc_a_q1),
    .adc_b_valid(adc_b_valid),
    .adc_b_i0(adc_b_i0),
    .adc_b_q0(adc_b_q0),
    .adc_b_i1(adc_b_i1),
    .adc_b_q1(adc_b_q1),
    .cfg_dc_shift(cfg_dc_shift),
    .aoa_acq_dc_freeze(aoa_acq_dc_freeze),
    .host_tb_load(host_tb_load),
    .host_tb_load_value(host_tb_load_value),
    .aoa_fe_a_i0(aoa_fe_a_i0),
    .aoa_fe_a_q0(aoa_fe_a_q0),
    .aoa_fe_a_i1(aoa_fe_a_i1),
    .aoa_fe_a_q1(aoa_fe_a_q1),
    .aoa_fe_b_i0(aoa_fe_b_i0),
    .aoa_fe_b_q0(aoa_fe_b_q0),
    .aoa_fe_b_i1(aoa_fe_b_i1),
    .aoa_fe_b_q1(aoa_fe_b_q1),
    .aoa_fe_time(aoa_fe_time),
    .sys_time(sys_time)
);
