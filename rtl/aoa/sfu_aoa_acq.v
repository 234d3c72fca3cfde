// Acquisition of the angle-of-arrival block, on antenna A alone. The
// baseband's correlator, detector and carrier estimate run on the corrected
// pairs exactly as in the ranging receiver, but nothing is derotated here.
// We place the tap window from the detected chip phase, derive the slips from
// the drift estimate and judge each period for the product unit until the
// marker, found with the carrier step turned back out of the pair product.

module sfu_aoa_acq #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    aoa_fe_a_i0,
    aoa_fe_a_q0,
    aoa_fe_a_i1,
    aoa_fe_a_q1,
    aoa_fe_time,
    cfg_rx_enable,
    cfg_det_factor,
    cfg_det_symbols,
    cfg_cfo_symbols,
    cfg_drift_ratio,
    cfg_marker_frac,
    cfg_min_symbols,
    host_code,
    host_rx_reset,
    rx_suspend,
    aoa_taps_close,
    aoa_taps_period,
    aoa_result_push,
    aoa_acq_period_start,
    aoa_acq_period_lane,
    aoa_acq_slip,
    aoa_acq_stop,
    aoa_acq_judge,
    aoa_acq_judge_period,
    aoa_acq_judge_last,
    aoa_acq_end,
    aoa_acq_end_status,
    aoa_acq_symbols,
    aoa_acq_base_time,
    aoa_acq_marker_time,
    aoa_acq_drift,
    aoa_acq_slip_start,
    aoa_acq_busy,
    aoa_acq_state,
    aoa_acq_dc_freeze
);

  // sfu_derived.vh sizes the baseband's accumulator words from ACC_WIDTH,
  // which this block does not have.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i1;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q1;
  input wire [TIME_W-1:0] aoa_fe_time;
  input wire cfg_rx_enable;
  input wire [FACTOR_W-1:0] cfg_det_factor;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_det_symbols;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_cfo_symbols;
  input wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  input wire [FACTOR_W-1:0] cfg_marker_frac;
  input wire [SYM_COUNT_W-1:0] cfg_min_symbols;
  input wire [CODE_W-1:0] host_code;
  input wire host_rx_reset;
  input wire rx_suspend;
  input wire aoa_taps_close;
  input wire [SYM_COUNT_W-1:0] aoa_taps_period;
  input wire aoa_result_push;
  output wire aoa_acq_period_start;
  output wire aoa_acq_period_lane;
  output wire [1:0] aoa_acq_slip;
  output wire aoa_acq_stop;
  output wire aoa_acq_judge;
  output wire [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  output wire aoa_acq_judge_last;
  output wire aoa_acq_end;
  output wire [RES_STATUS_W-1:0] aoa_acq_end_status;
  output wire [SYM_COUNT_W-1:0] aoa_acq_symbols;
  output wire [TIME_W-1:0] aoa_acq_base_time;
  output wire [TIME_W-1:0] aoa_acq_marker_time;
  output wire [AOA_DRIFT_W-1:0] aoa_acq_drift;
  output wire [AOA_SLIP_START_W-1:0] aoa_acq_slip_start;
  output wire aoa_acq_busy;
  output wire [ACQ_STATE_W-1:0] aoa_acq_state;
  output wire aoa_acq_dc_freeze;

  // input stage
  reg [ SAMPLE_W-1:0] aoa_in_i0_s1;
  reg [ SAMPLE_W-1:0] aoa_in_q0_s1;
  reg [ SAMPLE_W-1:0] aoa_in_i1_s1;
  reg [ SAMPLE_W-1:0] aoa_in_q1_s1;
  reg [ACQ_CYC_W-1:0] aoa_in_cycle_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_in_i0_s1 <= {SAMPLE_W{1'b0}};
      aoa_in_q0_s1 <= {SAMPLE_W{1'b0}};
      aoa_in_i1_s1 <= {SAMPLE_W{1'b0}};
      aoa_in_q1_s1 <= {SAMPLE_W{1'b0}};
      aoa_in_cycle_s1 <= {ACQ_CYC_W{1'b0}};
    end else begin
      aoa_in_i0_s1 <= aoa_fe_a_i0;
      aoa_in_q0_s1 <= aoa_fe_a_q0;
      aoa_in_i1_s1 <= aoa_fe_a_i1;
      aoa_in_q1_s1 <= aoa_fe_a_q1;
      aoa_in_cycle_s1 <= aoa_in_cycle_s1 + 1'b1;
    end
  end

  // local copies of the settings that feed multipliers
  reg [FACTOR_W-1:0] aoa_det_factor;
  reg [DRIFT_RATIO_W-1:0] aoa_drift_ratio;
  reg [FACTOR_W-1:0] aoa_marker_frac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_det_factor  <= {FACTOR_W{1'b0}};
      aoa_drift_ratio <= {DRIFT_RATIO_W{1'b0}};
      aoa_marker_frac <= {FACTOR_W{1'b0}};
    end else begin
      aoa_det_factor  <= cfg_det_factor;
      aoa_drift_ratio <= cfg_drift_ratio;
      aoa_marker_frac <= cfg_marker_frac;
    end
  end

  // suspend flag
  reg aoa_suspend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aoa_suspend <= 1'b0;
    else aoa_suspend <= rx_suspend;
  end

  // correlator
  wire acq_corr_valid;
  wire [ACQ_PHASE_W-1:0] acq_corr_phase;
  wire acq_corr_first;
  wire signed [ACQ_CORR_W-1:0] acq_corr_i;
  wire signed [ACQ_CORR_W-1:0] acq_corr_q;
  wire [ACQ_MAG_W-1:0] acq_corr_mag;

  sfu_acq_corr #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .acq_corr_in_cycle(aoa_in_cycle_s1),
      .acq_corr_in_i0(aoa_in_i0_s1),
      .acq_corr_in_q0(aoa_in_q0_s1),
      .acq_corr_in_i1(aoa_in_i1_s1),
      .acq_corr_in_q1(aoa_in_q1_s1),
      .host_code(host_code),
      .acq_corr_valid(acq_corr_valid),
      .acq_corr_phase(acq_corr_phase),
      .acq_corr_first(acq_corr_first),
      .acq_corr_i(acq_corr_i),
      .acq_corr_q(acq_corr_q),
      .acq_corr_mag(acq_corr_mag)
  );

  // detection and tracking
  wire aoa_acq_restart;
  wire aoa_acq_det_allow;
  wire acq_det_hit;
  wire [ACQ_PHASE_W-1:0] acq_det_phase;
  wire acq_trk_valid;
  wire signed [ACQ_CORR_W-1:0] acq_trk_i;
  wire signed [ACQ_CORR_W-1:0] acq_trk_q;
  wire signed [ACQ_CORR_W-1:0] acq_trk_held_i;
  wire signed [ACQ_CORR_W-1:0] acq_trk_held_q;
  wire acq_trk_lost;

  sfu_acq_detect #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_detect (
      .clk(clk),
      .rst_n(rst_n),
      .acq_det_restart(aoa_acq_restart),
      .acq_det_allow(aoa_acq_det_allow),
      .cfg_det_factor(aoa_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .acq_corr_valid(acq_corr_valid),
      .acq_corr_phase(acq_corr_phase),
      .acq_corr_first(acq_corr_first),
      .acq_corr_i(acq_corr_i),
      .acq_corr_q(acq_corr_q),
      .acq_corr_mag(acq_corr_mag),
      .acq_det_hit(acq_det_hit),
      .acq_det_phase(acq_det_phase),
      .acq_trk_valid(acq_trk_valid),
      .acq_trk_i(acq_trk_i),
      .acq_trk_q(acq_trk_q),
      .acq_trk_held_i(acq_trk_held_i),
      .acq_trk_held_q(acq_trk_held_q),
      .acq_trk_lost(acq_trk_lost)
  );

  // carrier estimate
  // Nothing is derotated here, so the tracking loop stays off, and the marker
  // is tested on the rotated product below rather than by this unit.
  // verilator lint_off UNUSEDSIGNAL
  wire acq_marker_hit;
  wire acq_cfo_update;
  wire signed [NCO_W-1:0] acq_cfo_update_step;
  // verilator lint_on UNUSEDSIGNAL
  wire acq_cfo_done;
  wire signed [NCO_W-1:0] acq_cfo_step;
  wire acq_cfo_dot_valid;
  wire signed [ACQ_PROD_W-1:0] acq_cfo_dot_re;
  wire signed [ACQ_PROD_W-1:0] acq_cfo_dot_im;
  wire signed [ACQ_PROD_W:0] acq_cfo_marker_limit;

  sfu_acq_cfo #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_cfo (
      .clk(clk),
      .rst_n(rst_n),
      .acq_cfo_restart(aoa_acq_restart),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_marker_frac(aoa_marker_frac),
      .acq_trk_valid(acq_trk_valid),
      .acq_trk_i(acq_trk_i),
      .acq_trk_q(acq_trk_q),
      .acq_trk_held_i(acq_trk_held_i),
      .acq_trk_held_q(acq_trk_held_q),
      .acq_marker_hit(acq_marker_hit),
      .acq_cfo_track(1'b0),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_step(acq_cfo_step),
      .acq_cfo_update(acq_cfo_update),
      .acq_cfo_update_step(acq_cfo_update_step),
      .acq_cfo_dot_valid(acq_cfo_dot_valid),
      .acq_cfo_dot_re(acq_cfo_dot_re),
      .acq_cfo_dot_im(acq_cfo_dot_im),
      .acq_cfo_marker_limit(acq_cfo_marker_limit)
  );

  // drift and rotated marker test
  wire aoa_acq_estimated;
  wire signed [ACQ_DRIFT_W-1:0] aoa_acq_drift_estimate;
  wire aoa_acq_decide;
  wire aoa_acq_decide_marker;

  sfu_aoa_acq_marker #(
      .FFT_N(FFT_N)
  ) u_marker (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_acq_restart(aoa_acq_restart),
      .cfg_drift_ratio(aoa_drift_ratio),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_step(acq_cfo_step),
      .acq_cfo_dot_valid(acq_cfo_dot_valid),
      .acq_cfo_dot_re(acq_cfo_dot_re),
      .acq_cfo_dot_im(acq_cfo_dot_im),
      .acq_cfo_marker_limit(acq_cfo_marker_limit),
      .aoa_acq_estimated(aoa_acq_estimated),
      .aoa_acq_drift_estimate(aoa_acq_drift_estimate),
      .aoa_acq_decide(aoa_acq_decide),
      .aoa_acq_decide_marker(aoa_acq_decide_marker)
  );

  // frame control
  sfu_aoa_acq_frame #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_min_symbols(cfg_min_symbols),
      .host_rx_reset(host_rx_reset),
      .aoa_acq_suspend(aoa_suspend),
      .aoa_acq_cycle(aoa_in_cycle_s1),
      .aoa_fe_time(aoa_fe_time),
      .acq_det_hit(acq_det_hit),
      .acq_det_phase(acq_det_phase),
      .acq_trk_valid(acq_trk_valid),
      .acq_trk_lost(acq_trk_lost),
      .aoa_acq_estimated(aoa_acq_estimated),
      .aoa_acq_drift_estimate(aoa_acq_drift_estimate),
      .aoa_acq_decide(aoa_acq_decide),
      .aoa_acq_decide_marker(aoa_acq_decide_marker),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_result_push(aoa_result_push),
      .aoa_acq_restart(aoa_acq_restart),
      .aoa_acq_det_allow(aoa_acq_det_allow),
      .aoa_acq_period_start(aoa_acq_period_start),
      .aoa_acq_period_lane(aoa_acq_period_lane),
      .aoa_acq_slip(aoa_acq_slip),
      .aoa_acq_stop(aoa_acq_stop),
      .aoa_acq_judge(aoa_acq_judge),
      .aoa_acq_judge_period(aoa_acq_judge_period),
      .aoa_acq_judge_last(aoa_acq_judge_last),
      .aoa_acq_end(aoa_acq_end),
      .aoa_acq_end_status(aoa_acq_end_status),
      .aoa_acq_symbols(aoa_acq_symbols),
      .aoa_acq_base_time(aoa_acq_base_time),
      .aoa_acq_marker_time(aoa_acq_marker_time),
      .aoa_acq_drift(aoa_acq_drift),
      .aoa_acq_slip_start(aoa_acq_slip_start),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_acq_state(aoa_acq_state),
      .aoa_acq_dc_freeze(aoa_acq_dc_freeze)
  );

endmodule
