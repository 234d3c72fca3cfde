// The acquisition unit finds the preamble, removes its carrier offset and
// folds its symbols into the accumulator for the correlation engine. We
// register the front-end pair with its system time and feed both the
// correlator and the delay buffer from that stage. The accumulator works on
// the delayed stream, so a marker decision still ends it on a grid boundary.

module sfu_acq #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    fe_valid,
    fe_i0,
    fe_q0,
    fe_i1,
    fe_q1,
    fe_time,
    cfg_rx_enable,
    cfg_det_factor,
    cfg_det_symbols,
    cfg_cfo_symbols,
    cfg_drift_ratio,
    cfg_acc_symbols,
    cfg_min_acc,
    cfg_marker_frac,
    cfg_guard,
    host_code,
    host_rx_reset,
    tsu_rx_suspend,
    acq_dc_freeze,
    acq_nco_clear,
    acq_nco_add,
    acq_nco_step,
    acq_state,
    acq_busy,
    acq_frame_done,
    acq_frame_status,
    acq_b0_time,
    acq_marker_symbol,
    acq_slip_sum,
    acq_acc_ready,
    acq_acc_count,
    acq_acc_sat,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    acq_acc_rd_data,
    fft_acc_release
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire fe_valid;
  input wire [SAMPLE_W-1:0] fe_i0;
  input wire [SAMPLE_W-1:0] fe_q0;
  input wire [SAMPLE_W-1:0] fe_i1;
  input wire [SAMPLE_W-1:0] fe_q1;
  input wire [TIME_W-1:0] fe_time;
  input wire cfg_rx_enable;
  input wire [FACTOR_W-1:0] cfg_det_factor;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_det_symbols;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_cfo_symbols;
  input wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  input wire [SYM_COUNT_W-1:0] cfg_acc_symbols;
  input wire [SYM_COUNT_W-1:0] cfg_min_acc;
  input wire [FACTOR_W-1:0] cfg_marker_frac;
  input wire [INDEX_W-1:0] cfg_guard;
  input wire [CODE_W-1:0] host_code;
  input wire host_rx_reset;
  input wire tsu_rx_suspend;
  output wire acq_dc_freeze;
  output wire acq_nco_clear;
  output wire acq_nco_add;
  output wire [NCO_W-1:0] acq_nco_step;
  output wire [ACQ_STATE_W-1:0] acq_state;
  output wire acq_busy;
  output wire acq_frame_done;
  output wire [RES_STATUS_W-1:0] acq_frame_status;
  output wire [TIME_W-1:0] acq_b0_time;
  output wire [SYM_COUNT_W-1:0] acq_marker_symbol;
  output wire [SLIP_SUM_W-1:0] acq_slip_sum;
  output wire acq_acc_ready;
  output wire [SYM_COUNT_W-1:0] acq_acc_count;
  output wire acq_acc_sat;
  input wire fft_acc_rd_en;
  input wire [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  output wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;
  input wire fft_acc_release;

  // input stage, a missing pair counts as zero
  reg [SAMPLE_W-1:0] acq_in_i0_s1;
  reg [SAMPLE_W-1:0] acq_in_q0_s1;
  reg [SAMPLE_W-1:0] acq_in_i1_s1;
  reg [SAMPLE_W-1:0] acq_in_q1_s1;
  reg [TIME_W-1:0] acq_in_time_s1;
  reg [ACQ_CYC_W-1:0] acq_in_cycle_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_in_i0_s1 <= {SAMPLE_W{1'b0}};
      acq_in_q0_s1 <= {SAMPLE_W{1'b0}};
      acq_in_i1_s1 <= {SAMPLE_W{1'b0}};
      acq_in_q1_s1 <= {SAMPLE_W{1'b0}};
      acq_in_time_s1 <= {TIME_W{1'b0}};
      acq_in_cycle_s1 <= {ACQ_CYC_W{1'b0}};
    end else begin
      acq_in_i0_s1 <= fe_valid ? fe_i0 : {SAMPLE_W{1'b0}};
      acq_in_q0_s1 <= fe_valid ? fe_q0 : {SAMPLE_W{1'b0}};
      acq_in_i1_s1 <= fe_valid ? fe_i1 : {SAMPLE_W{1'b0}};
      acq_in_q1_s1 <= fe_valid ? fe_q1 : {SAMPLE_W{1'b0}};
      acq_in_time_s1 <= fe_time;
      acq_in_cycle_s1 <= acq_in_cycle_s1 + 1'b1;
    end
  end

  // local copies of settings
  // The host registers lie across the block from our multipliers, so we
  // take each setting through a register here. A setting changes only
  // between frames, which leaves the cycle of lag unseen.
  reg [FACTOR_W-1:0] acq_det_factor;
  reg [DRIFT_RATIO_W-1:0] acq_drift_ratio;
  reg [FACTOR_W-1:0] acq_marker_frac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_det_factor  <= {FACTOR_W{1'b0}};
      acq_drift_ratio <= {DRIFT_RATIO_W{1'b0}};
      acq_marker_frac <= {FACTOR_W{1'b0}};
    end else begin
      acq_det_factor  <= cfg_det_factor;
      acq_drift_ratio <= cfg_drift_ratio;
      acq_marker_frac <= cfg_marker_frac;
    end
  end

  // suspend flag
  // The timestamp unit raises the suspend from a compare of system time, so
  // we register it before it steers the frame states. The unit then stops and
  // resumes one cycle after the transmitter.
  reg acq_suspend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acq_suspend <= 1'b0;
    else acq_suspend <= tsu_rx_suspend;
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
      .acq_corr_in_cycle(acq_in_cycle_s1),
      .acq_corr_in_i0(acq_in_i0_s1),
      .acq_corr_in_q0(acq_in_q0_s1),
      .acq_corr_in_i1(acq_in_i1_s1),
      .acq_corr_in_q1(acq_in_q1_s1),
      .host_code(host_code),
      .acq_corr_valid(acq_corr_valid),
      .acq_corr_phase(acq_corr_phase),
      .acq_corr_first(acq_corr_first),
      .acq_corr_i(acq_corr_i),
      .acq_corr_q(acq_corr_q),
      .acq_corr_mag(acq_corr_mag)
  );

  // detection and tracking
  wire acq_ctrl_restart;
  wire acq_ctrl_det_allow;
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
      .acq_det_restart(acq_ctrl_restart),
      .acq_det_allow(acq_ctrl_det_allow),
      .cfg_det_factor(acq_det_factor),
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

  // carrier estimate and marker
  wire acq_marker_hit;
  wire acq_ctrl_track;
  wire acq_cfo_done;
  wire signed [NCO_W-1:0] acq_cfo_step;
  wire acq_cfo_update;
  wire signed [NCO_W-1:0] acq_cfo_update_step;
  // The marker test here is the carrier unit's own, so its product outputs are spare.
  // verilator lint_off UNUSEDSIGNAL
  wire acq_cfo_dot_valid;
  wire signed [ACQ_PROD_W-1:0] acq_cfo_dot_re;
  wire signed [ACQ_PROD_W-1:0] acq_cfo_dot_im;
  wire signed [ACQ_PROD_W:0] acq_cfo_marker_limit;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_cfo #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_cfo (
      .clk(clk),
      .rst_n(rst_n),
      .acq_cfo_restart(acq_ctrl_restart),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_marker_frac(acq_marker_frac),
      .acq_trk_valid(acq_trk_valid),
      .acq_trk_i(acq_trk_i),
      .acq_trk_q(acq_trk_q),
      .acq_trk_held_i(acq_trk_held_i),
      .acq_trk_held_q(acq_trk_held_q),
      .acq_marker_hit(acq_marker_hit),
      .acq_cfo_track(acq_ctrl_track),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_step(acq_cfo_step),
      .acq_cfo_update(acq_cfo_update),
      .acq_cfo_update_step(acq_cfo_update_step),
      .acq_cfo_dot_valid(acq_cfo_dot_valid),
      .acq_cfo_dot_re(acq_cfo_dot_re),
      .acq_cfo_dot_im(acq_cfo_dot_im),
      .acq_cfo_marker_limit(acq_cfo_marker_limit)
  );

  // delay buffer
  wire [INDEX_W-1:0] acq_ctrl_guard;
  wire acq_grid_drop_next;
  wire acq_grid_repeat_next;
  wire [ACQ_DLY_CW-1:0] acq_dly_cycles;
  // The queue state, slip strobes and bank strobes below are watched by the
  // bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire acq_grid_drop;
  wire acq_grid_repeat;
  wire acq_dly_running;
  wire acq_dly_underrun;
  // verilator lint_on UNUSEDSIGNAL
  wire [SAMPLE_W-1:0] acq_dly_i0;
  wire [SAMPLE_W-1:0] acq_dly_q0;
  wire [SAMPLE_W-1:0] acq_dly_i1;
  wire [SAMPLE_W-1:0] acq_dly_q1;

  sfu_acq_delay #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .acq_dly_cycle(acq_in_cycle_s1[ACQ_DLY_TURN_W-1:0]),
      .acq_dly_in_i0(acq_in_i0_s1),
      .acq_dly_in_q0(acq_in_q0_s1),
      .acq_dly_in_i1(acq_in_i1_s1),
      .acq_dly_in_q1(acq_in_q1_s1),
      .acq_dly_restart(acq_ctrl_restart),
      .acq_dly_guard(acq_ctrl_guard),
      .acq_dly_drop_next(acq_grid_drop_next),
      .acq_dly_repeat_next(acq_grid_repeat_next),
      .acq_dly_cycles(acq_dly_cycles),
      .acq_dly_running(acq_dly_running),
      .acq_dly_underrun(acq_dly_underrun),
      .acq_dly_out_i0(acq_dly_i0),
      .acq_dly_out_q0(acq_dly_q0),
      .acq_dly_out_i1(acq_dly_i1),
      .acq_dly_out_q1(acq_dly_q1)
  );

  // grid
  wire acq_ctrl_b0;
  wire acq_ctrl_stop;
  // Steps stay within 20 bits for N of 256 or more.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [NCO_W-1:0] acq_ctrl_step;
  // verilator lint_on UNUSEDSIGNAL
  wire [SYM_COUNT_W-1:0] acq_ctrl_acc_target;
  wire acq_grid_acc_en;
  wire acq_grid_acc_first;
  wire [ACQ_CYC_W-1:0] acq_grid_acc_pos;
  wire acq_grid_end;
  wire [SYM_COUNT_W-1:0] acq_grid_jm;
  wire [SYM_COUNT_W-1:0] acq_grid_kused;
  wire [SLIP_SUM_W-1:0] acq_grid_slip_sum;

  sfu_acq_grid #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_grid (
      .clk(clk),
      .rst_n(rst_n),
      .acq_grid_restart(acq_ctrl_restart),
      .acq_grid_b0(acq_ctrl_b0),
      .acq_grid_stop(acq_ctrl_stop),
      .acq_grid_delay(acq_dly_cycles),
      .acq_grid_step(acq_ctrl_step[ACQ_STEP_W-1:0]),
      .acq_grid_acc_target(acq_ctrl_acc_target),
      .cfg_drift_ratio(acq_drift_ratio),
      .acq_grid_drop(acq_grid_drop),
      .acq_grid_repeat(acq_grid_repeat),
      .acq_grid_drop_next(acq_grid_drop_next),
      .acq_grid_repeat_next(acq_grid_repeat_next),
      .acq_grid_acc_en(acq_grid_acc_en),
      .acq_grid_acc_first(acq_grid_acc_first),
      .acq_grid_acc_pos(acq_grid_acc_pos),
      .acq_grid_end(acq_grid_end),
      .acq_grid_jm(acq_grid_jm),
      .acq_grid_kused(acq_grid_kused),
      .acq_grid_slip_sum(acq_grid_slip_sum)
  );

  // accumulator
  // verilator lint_off UNUSEDSIGNAL
  wire [BANKS-1:0] acq_acc_bank_rd;
  wire [BANKS-1:0] acq_acc_bank_wr;
  wire acq_acc_pending;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_accum #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .acq_acc_en(acq_grid_acc_en),
      .acq_acc_first(acq_grid_acc_first),
      .acq_acc_pos(acq_grid_acc_pos),
      .acq_acc_in_i0(acq_dly_i0),
      .acq_acc_in_q0(acq_dly_q0),
      .acq_acc_in_i1(acq_dly_i1),
      .acq_acc_in_q1(acq_dly_q1),
      .acq_acc_engine(acq_acc_ready),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .acq_acc_bank_rd(acq_acc_bank_rd),
      .acq_acc_bank_wr(acq_acc_bank_wr),
      .acq_acc_pending(acq_acc_pending),
      .acq_acc_sat(acq_acc_sat)
  );

  // frame control
  sfu_acq_ctrl #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_acc_symbols(cfg_acc_symbols),
      .cfg_min_acc(cfg_min_acc),
      .cfg_guard(cfg_guard),
      .host_rx_reset(host_rx_reset),
      .tsu_rx_suspend(acq_suspend),
      .fft_acc_release(fft_acc_release),
      .acq_ctrl_cycle(acq_in_cycle_s1),
      .acq_ctrl_time(acq_in_time_s1),
      .acq_det_hit(acq_det_hit),
      .acq_det_phase(acq_det_phase),
      .acq_trk_valid(acq_trk_valid),
      .acq_trk_lost(acq_trk_lost),
      .acq_marker_hit(acq_marker_hit),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_step(acq_cfo_step),
      .acq_cfo_update(acq_cfo_update),
      .acq_cfo_update_step(acq_cfo_update_step),
      .acq_grid_end(acq_grid_end),
      .acq_grid_jm(acq_grid_jm),
      .acq_grid_kused(acq_grid_kused),
      .acq_grid_slip_sum(acq_grid_slip_sum),
      .acq_ctrl_restart(acq_ctrl_restart),
      .acq_ctrl_det_allow(acq_ctrl_det_allow),
      .acq_ctrl_track(acq_ctrl_track),
      .acq_ctrl_guard(acq_ctrl_guard),
      .acq_ctrl_b0(acq_ctrl_b0),
      .acq_ctrl_stop(acq_ctrl_stop),
      .acq_ctrl_step(acq_ctrl_step),
      .acq_ctrl_acc_target(acq_ctrl_acc_target),
      .acq_dc_freeze(acq_dc_freeze),
      .acq_nco_clear(acq_nco_clear),
      .acq_nco_add(acq_nco_add),
      .acq_nco_step(acq_nco_step),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .acq_frame_done(acq_frame_done),
      .acq_frame_status(acq_frame_status),
      .acq_b0_time(acq_b0_time),
      .acq_marker_symbol(acq_marker_symbol),
      .acq_slip_sum(acq_slip_sum),
      .acq_acc_ready(acq_acc_ready),
      .acq_acc_count(acq_acc_count)
  );

endmodule
