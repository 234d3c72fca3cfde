// Front end and timebase assertions

module sfu_fe_checker (
    clk,
    rst_n,
    adc_valid,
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

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fe.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire acq_nco_clear;
  input wire acq_nco_add;
  input wire [NCO_W-1:0] acq_nco_step;
  input wire host_tb_load;
  input wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  input wire fe_valid;
  input wire [SAMPLE_W-1:0] fe_i0;
  input wire [SAMPLE_W-1:0] fe_q0;
  input wire [SAMPLE_W-1:0] fe_i1;
  input wire [SAMPLE_W-1:0] fe_q1;
  input wire [TIME_W-1:0] fe_time;
  input wire [NCO_W-1:0] fe_nco_word;
  input wire [TIME_W-1:0] sys_time;

  localparam WARMUP_W = 4;

  // cycles since reset, saturating
  // Every property waits for fe_settled and is off during reset. The reset
  // reaches fe_warmup only at the first clock edge when rst_n starts low,
  // so from a random initial state fe_settled alone can be true at that edge.
  reg [WARMUP_W-1:0] fe_warmup;
  wire fe_settled;

  // expected values from the previous cycles
  reg [TIME_W-1:0] fe_time_expected;
  reg [FE_LATENCY*TIME_W-1:0] fe_time_history;
  reg [FE_LATENCY-1:0] fe_valid_history;
  reg [NCO_W-1:0] fe_word_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_warmup <= {WARMUP_W{1'b0}};
    else if (!fe_settled) fe_warmup <= fe_warmup + 1'b1;
  end

  assign fe_settled = (fe_warmup > FE_LATENCY);

  always @(posedge clk) begin
    if (host_tb_load) fe_time_expected <= {host_tb_load_value, {TIME_CYCLE_LSB{1'b0}}};
    else fe_time_expected <= sys_time + TIME_CYCLE_STEP;
    fe_time_history  <= {fe_time_history[(FE_LATENCY-1)*TIME_W-1:0], sys_time};
    fe_valid_history <= {fe_valid_history[FE_LATENCY-2:0], adc_valid};
    if (acq_nco_clear) fe_word_expected <= {NCO_W{1'b0}};
    else if (acq_nco_add) fe_word_expected <= fe_nco_word + acq_nco_step;
    else fe_word_expected <= fe_nco_word;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // timebase
  a_time_low_zero :
  assert property (fe_settled |-> sys_time[TIME_CYCLE_LSB-1:0] == 0);

  a_time_step_or_load :
  assert property (fe_settled |-> sys_time == fe_time_expected);

  // pair time and valid follow the port by the latency
  a_fe_time :
  assert property (fe_settled |-> fe_time == fe_time_history[(FE_LATENCY-1)*TIME_W+:TIME_W]);

  a_fe_valid :
  assert property (fe_settled |-> fe_valid == fe_valid_history[FE_LATENCY-1]);

  a_idle_zero :
  assert property (fe_settled && !fe_valid |-> {fe_i0, fe_q0, fe_i1, fe_q1} == 0);

  // frequency word
  a_word :
  assert property (fe_settled |-> fe_nco_word == fe_word_expected);

  c_time_load :
  cover property (fe_settled && host_tb_load);

  c_time_wrap :
  cover property (fe_settled && sys_time == 0);

endmodule

bind sfu_fe sfu_fe_checker u_sfu_fe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .acq_nco_clear(acq_nco_clear),
    .acq_nco_add(acq_nco_add),
    .acq_nco_step(acq_nco_step),
    .host_tb_load(host_tb_load),
    .host_tb_load_value(host_tb_load_value),
    .fe_valid(fe_valid),
    .fe_i0(fe_i0),
    .fe_q0(fe_q0),
    .fe_i1(fe_i1),
    .fe_q1(fe_q1),
    .fe_time(fe_time),
    .fe_nco_word(fe_nco_word),
    .sys_time(sys_time)
);
