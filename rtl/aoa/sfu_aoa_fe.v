// Angle-of-arrival front end.
// Each antenna passes the baseband's capture and DC removal, with one time
// constant and one freeze for both, and the corrected Q9.2 pairs are saturated
// to ten bits. The baseband's time counter runs beside them, and we carry each
// pair's port time down the same pipeline so that aoa_fe_time stays exact
// across a timebase load.

module sfu_aoa_fe (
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

  // The shared constants serve every unit, so most are unused here.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fe.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // antenna A
  input wire adc_a_valid;
  input wire [ADC_W-1:0] adc_a_i0;
  input wire [ADC_W-1:0] adc_a_q0;
  input wire [ADC_W-1:0] adc_a_i1;
  input wire [ADC_W-1:0] adc_a_q1;

  // antenna B
  input wire adc_b_valid;
  input wire [ADC_W-1:0] adc_b_i0;
  input wire [ADC_W-1:0] adc_b_q0;
  input wire [ADC_W-1:0] adc_b_i1;
  input wire [ADC_W-1:0] adc_b_q1;

  // DC control
  input wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  input wire aoa_acq_dc_freeze;

  // timebase load
  input wire host_tb_load;
  input wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  // samples to acquisition and taps
  output wire [SAMPLE_W-1:0] aoa_fe_a_i0;
  output wire [SAMPLE_W-1:0] aoa_fe_a_q0;
  output wire [SAMPLE_W-1:0] aoa_fe_a_i1;
  output wire [SAMPLE_W-1:0] aoa_fe_a_q1;
  output wire [SAMPLE_W-1:0] aoa_fe_b_i0;
  output wire [SAMPLE_W-1:0] aoa_fe_b_q0;
  output wire [SAMPLE_W-1:0] aoa_fe_b_i1;
  output wire [SAMPLE_W-1:0] aoa_fe_b_q1;
  output wire [TIME_W-1:0] aoa_fe_time;
  output wire [TIME_W-1:0] sys_time;

  localparam LATENCY = 3;
  localparam COMPONENTS = 4;
  localparam SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // timebase
  wire [TIME_CYCLE_W-1:0] aoa_fe_cycle;
  reg [LATENCY*TIME_CYCLE_W-1:0] aoa_fe_time_pipe;

  // corrected pairs, {q1, i1, q0, i0}
  wire [COMPONENTS*FE_CORR_W-1:0] aoa_fe_a_s2;
  wire [COMPONENTS*FE_CORR_W-1:0] aoa_fe_b_s2;
  reg [COMPONENTS*SAMPLE_W-1:0] aoa_fe_a_s3;
  reg [COMPONENTS*SAMPLE_W-1:0] aoa_fe_b_s3;

  // An invalid pair already leaves the DC removal as zeros, and no unit
  // downstream takes a valid.
  // verilator lint_off UNUSEDSIGNAL
  wire aoa_fe_a_valid_s2;
  wire aoa_fe_b_valid_s2;
  // verilator lint_on UNUSEDSIGNAL

  function [SAMPLE_W-1:0] saturate;
    input [FE_CORR_W-1:0] value;
    begin
      if ($signed(value) > SAMPLE_MAX) saturate = SAMPLE_MAX[SAMPLE_W-1:0];
      else if ($signed(value) < SAMPLE_MIN) saturate = SAMPLE_MIN[SAMPLE_W-1:0];
      else saturate = value[SAMPLE_W-1:0];
    end
  endfunction

  // system time
  sfu_fe_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .fe_time_cycle(aoa_fe_cycle),
      .sys_time(sys_time)
  );

  // DC removal, antenna A
  sfu_fe_dc u_dc_a (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_a_valid),
      .adc_i0(adc_a_i0),
      .adc_q0(adc_a_q0),
      .adc_i1(adc_a_i1),
      .adc_q1(adc_a_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .acq_dc_freeze(aoa_acq_dc_freeze),
      .fe_valid_s2(aoa_fe_a_valid_s2),
      .fe_i0_s2(aoa_fe_a_s2[0*FE_CORR_W+:FE_CORR_W]),
      .fe_q0_s2(aoa_fe_a_s2[1*FE_CORR_W+:FE_CORR_W]),
      .fe_i1_s2(aoa_fe_a_s2[2*FE_CORR_W+:FE_CORR_W]),
      .fe_q1_s2(aoa_fe_a_s2[3*FE_CORR_W+:FE_CORR_W])
  );

  // DC removal, antenna B
  sfu_fe_dc u_dc_b (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_b_valid),
      .adc_i0(adc_b_i0),
      .adc_q0(adc_b_q0),
      .adc_i1(adc_b_i1),
      .adc_q1(adc_b_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .acq_dc_freeze(aoa_acq_dc_freeze),
      .fe_valid_s2(aoa_fe_b_valid_s2),
      .fe_i0_s2(aoa_fe_b_s2[0*FE_CORR_W+:FE_CORR_W]),
      .fe_q0_s2(aoa_fe_b_s2[1*FE_CORR_W+:FE_CORR_W]),
      .fe_i1_s2(aoa_fe_b_s2[2*FE_CORR_W+:FE_CORR_W]),
      .fe_q1_s2(aoa_fe_b_s2[3*FE_CORR_W+:FE_CORR_W])
  );

  // saturation to ten bits
  genvar component;
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_saturate
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          aoa_fe_a_s3[component*SAMPLE_W+:SAMPLE_W] <= {SAMPLE_W{1'b0}};
          aoa_fe_b_s3[component*SAMPLE_W+:SAMPLE_W] <= {SAMPLE_W{1'b0}};
        end else begin
          aoa_fe_a_s3[component*SAMPLE_W+:SAMPLE_W] <= saturate(
              aoa_fe_a_s2[component*FE_CORR_W+:FE_CORR_W]
          );
          aoa_fe_b_s3[component*SAMPLE_W+:SAMPLE_W] <= saturate(
              aoa_fe_b_s2[component*FE_CORR_W+:FE_CORR_W]
          );
        end
      end
    end
  endgenerate

  // port time of each pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aoa_fe_time_pipe <= {(LATENCY * TIME_CYCLE_W) {1'b0}};
    else aoa_fe_time_pipe <= {aoa_fe_time_pipe[(LATENCY-1)*TIME_CYCLE_W-1:0], aoa_fe_cycle};
  end

  assign aoa_fe_a_i0 = aoa_fe_a_s3[0*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_a_q0 = aoa_fe_a_s3[1*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_a_i1 = aoa_fe_a_s3[2*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_a_q1 = aoa_fe_a_s3[3*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_b_i0 = aoa_fe_b_s3[0*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_b_q0 = aoa_fe_b_s3[1*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_b_i1 = aoa_fe_b_s3[2*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_b_q1 = aoa_fe_b_s3[3*SAMPLE_W+:SAMPLE_W];
  assign aoa_fe_time = {
    aoa_fe_time_pipe[(LATENCY-1)*TIME_CYCLE_W+:TIME_CYCLE_W], {TIME_CYCLE_LSB{1'b0}}
  };

endmodule
