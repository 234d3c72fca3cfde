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
  input wire [3:0] cfg_det_symbols;
  input wire [3:0] cfg_cfo_symbols;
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
  reg [SAMPLE_W-1:0] in_i0_s1;
  reg [SAMPLE_W-1:0] in_q0_s1;
  reg [SAMPLE_W-1:0] in_i1_s1;
  reg [SAMPLE_W-1:0] in_q1_s1;
  reg [TIME_W-1:0] in_time_s1;
  reg [ACQ_CYC_W-1:0] in_cycle_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_i0_s1 <= {SAMPLE_W{1'b0}};
      in_q0_s1 <= {SAMPLE_W{1'b0}};
      in_i1_s1 <= {SAMPLE_W{1'b0}};
      in_q1_s1 <= {SAMPLE_W{1'b0}};
      in_time_s1 <= {TIME_W{1'b0}};
      in_cycle_s1 <= {ACQ_CYC_W{1'b0}};
    end else begin
      in_i0_s1 <= fe_valid ? fe_i0 : {SAMPLE_W{1'b0}};
      in_q0_s1 <= fe_valid ? fe_q0 : {SAMPLE_W{1'b0}};
      in_i1_s1 <= fe_valid ? fe_i1 : {SAMPLE_W{1'b0}};
      in_q1_s1 <= fe_valid ? fe_q1 : {SAMPLE_W{1'b0}};
      in_time_s1 <= fe_time;
      in_cycle_s1 <= in_cycle_s1 + 1'b1;
    end
  end

  // correlator
  wire corr_valid;
  wire [ACQ_PHASE_W-1:0] corr_phase;
  wire signed [ACQ_CORR_W-1:0] corr_i;
  wire signed [ACQ_CORR_W-1:0] corr_q;
  wire [ACQ_MAG_W-1:0] corr_mag;

  sfu_acq_corr #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .corr_in_cycle(in_cycle_s1),
      .corr_in_i0(in_i0_s1),
      .corr_in_q0(in_q0_s1),
      .corr_in_i1(in_i1_s1),
      .corr_in_q1(in_q1_s1),
      .host_code(host_code),
      .corr_valid(corr_valid),
      .corr_phase(corr_phase),
      .corr_i(corr_i),
      .corr_q(corr_q),
      .corr_mag(corr_mag)
  );

  // detection and tracking
  wire ctrl_restart;
  wire ctrl_det_allow;
  wire det_hit;
  wire [ACQ_PHASE_W-1:0] det_phase;
  wire trk_valid;
  wire signed [ACQ_CORR_W-1:0] trk_i;
  wire signed [ACQ_CORR_W-1:0] trk_q;
  wire signed [ACQ_CORR_W-1:0] trk_held_i;
  wire signed [ACQ_CORR_W-1:0] trk_held_q;
  wire trk_lost;

  sfu_acq_detect #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_detect (
      .clk(clk),
      .rst_n(rst_n),
      .det_restart(ctrl_restart),
      .det_allow(ctrl_det_allow),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .corr_valid(corr_valid),
      .corr_phase(corr_phase),
      .corr_i(corr_i),
      .corr_q(corr_q),
      .corr_mag(corr_mag),
      .det_hit(det_hit),
      .det_phase(det_phase),
      .trk_valid(trk_valid),
      .trk_i(trk_i),
      .trk_q(trk_q),
      .trk_held_i(trk_held_i),
      .trk_held_q(trk_held_q),
      .trk_lost(trk_lost)
  );

  // carrier estimate and marker
  wire marker_hit;
  wire ctrl_track;
  wire cfo_done;
  wire signed [NCO_W-1:0] cfo_step;
  wire cfo_update;
  wire signed [NCO_W-1:0] cfo_update_step;

  sfu_acq_cfo #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_cfo (
      .clk(clk),
      .rst_n(rst_n),
      .cfo_restart(ctrl_restart),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_marker_frac(cfg_marker_frac),
      .trk_valid(trk_valid),
      .trk_i(trk_i),
      .trk_q(trk_q),
      .trk_held_i(trk_held_i),
      .trk_held_q(trk_held_q),
      .marker_hit(marker_hit),
      .cfo_track(ctrl_track),
      .cfo_done(cfo_done),
      .cfo_step(cfo_step),
      .cfo_update(cfo_update),
      .cfo_update_step(cfo_update_step)
  );

  // delay buffer
  wire [INDEX_W-1:0] ctrl_guard;
  wire grid_drop;
  wire grid_repeat;
  wire [ACQ_DLY_CW-1:0] dly_cycles;
  // The queue state and bank strobes below are watched by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire dly_running;
  wire dly_underrun;
  // verilator lint_on UNUSEDSIGNAL
  wire [SAMPLE_W-1:0] dly_i0;
  wire [SAMPLE_W-1:0] dly_q0;
  wire [SAMPLE_W-1:0] dly_i1;
  wire [SAMPLE_W-1:0] dly_q1;

  sfu_acq_delay #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .dly_cycle(in_cycle_s1[1:0]),
      .dly_in_i0(in_i0_s1),
      .dly_in_q0(in_q0_s1),
      .dly_in_i1(in_i1_s1),
      .dly_in_q1(in_q1_s1),
      .dly_restart(ctrl_restart),
      .dly_guard(ctrl_guard),
      .dly_drop(grid_drop),
      .dly_repeat(grid_repeat),
      .dly_cycles(dly_cycles),
      .dly_running(dly_running),
      .dly_underrun(dly_underrun),
      .dly_out_i0(dly_i0),
      .dly_out_q0(dly_q0),
      .dly_out_i1(dly_i1),
      .dly_out_q1(dly_q1)
  );

  // grid
  wire ctrl_b0;
  wire ctrl_stop;
  // Steps stay within 20 bits for N of 256 or more.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [NCO_W-1:0] ctrl_step;
  // verilator lint_on UNUSEDSIGNAL
  wire [SYM_COUNT_W-1:0] ctrl_acc_target;
  wire grid_acc_en;
  wire grid_acc_first;
  wire [ACQ_CYC_W-1:0] grid_acc_pos;
  wire grid_end;
  wire [SYM_COUNT_W-1:0] grid_jm;
  wire [SYM_COUNT_W-1:0] grid_kused;
  wire [SLIP_SUM_W-1:0] grid_slip_sum;

  sfu_acq_grid #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_grid (
      .clk(clk),
      .rst_n(rst_n),
      .grid_restart(ctrl_restart),
      .grid_b0(ctrl_b0),
      .grid_stop(ctrl_stop),
      .grid_delay(dly_cycles),
      .grid_step(ctrl_step[ACQ_STEP_W-1:0]),
      .grid_acc_target(ctrl_acc_target),
      .cfg_drift_ratio(cfg_drift_ratio),
      .grid_drop(grid_drop),
      .grid_repeat(grid_repeat),
      .grid_acc_en(grid_acc_en),
      .grid_acc_first(grid_acc_first),
      .grid_acc_pos(grid_acc_pos),
      .grid_end(grid_end),
      .grid_jm(grid_jm),
      .grid_kused(grid_kused),
      .grid_slip_sum(grid_slip_sum)
  );

  // accumulator
  // verilator lint_off UNUSEDSIGNAL
  wire [BANKS-1:0] acc_bank_rd;
  wire [BANKS-1:0] acc_bank_wr;
  wire acc_pending;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_accum #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .acc_en(grid_acc_en),
      .acc_first(grid_acc_first),
      .acc_pos(grid_acc_pos),
      .acc_in_i0(dly_i0),
      .acc_in_q0(dly_q0),
      .acc_in_i1(dly_i1),
      .acc_in_q1(dly_q1),
      .acc_engine(acq_acc_ready),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .acc_bank_rd(acc_bank_rd),
      .acc_bank_wr(acc_bank_wr),
      .acc_pending(acc_pending),
      .acc_sat(acq_acc_sat)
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
      .tsu_rx_suspend(tsu_rx_suspend),
      .fft_acc_release(fft_acc_release),
      .ctrl_cycle(in_cycle_s1),
      .ctrl_time(in_time_s1),
      .det_hit(det_hit),
      .det_phase(det_phase),
      .trk_valid(trk_valid),
      .trk_lost(trk_lost),
      .marker_hit(marker_hit),
      .cfo_done(cfo_done),
      .cfo_step(cfo_step),
      .cfo_update(cfo_update),
      .cfo_update_step(cfo_update_step),
      .grid_end(grid_end),
      .grid_jm(grid_jm),
      .grid_kused(grid_kused),
      .grid_slip_sum(grid_slip_sum),
      .ctrl_restart(ctrl_restart),
      .ctrl_det_allow(ctrl_det_allow),
      .ctrl_track(ctrl_track),
      .ctrl_guard(ctrl_guard),
      .ctrl_b0(ctrl_b0),
      .ctrl_stop(ctrl_stop),
      .ctrl_step(ctrl_step),
      .ctrl_acc_target(ctrl_acc_target),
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
