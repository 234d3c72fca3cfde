// Starfruit-UWB angle-of-arrival block.
// Samples of both antennas flow from the front end into acquisition, which
// works on antenna A, and into the tap correlators, which work on both. The
// cross product unit sums the taps of every judged period, and the angle unit
// turns the sums into a result entry for the host interface, which also owns
// the registers, the code, the table and the FIFO. Every unit runs on clk with
// the synchronized reset.

module sfu_aoa #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // antenna A
    input wire adc_a_valid,
    input wire [7:0] adc_a_i0,
    input wire [7:0] adc_a_q0,
    input wire [7:0] adc_a_i1,
    input wire [7:0] adc_a_q1,

    // antenna B
    input wire adc_b_valid,
    input wire [7:0] adc_b_i0,
    input wire [7:0] adc_b_q0,
    input wire [7:0] adc_b_i1,
    input wire [7:0] adc_b_q1,

    input wire rx_suspend,

    // APB4
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,

    output wire irq
);

  // The shared size list also sizes the baseband's accumulator, which this
  // block does not have.
  localparam ACC_WIDTH = 20;

  // Each unit uses only some of the shared constants.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_regs.vh"
  // verilator lint_on UNUSEDPARAM

  wire rst_sync_n;

  // front end
  wire [SAMPLE_W-1:0] aoa_fe_a_i0;
  wire [SAMPLE_W-1:0] aoa_fe_a_q0;
  wire [SAMPLE_W-1:0] aoa_fe_a_i1;
  wire [SAMPLE_W-1:0] aoa_fe_a_q1;
  wire [SAMPLE_W-1:0] aoa_fe_b_i0;
  wire [SAMPLE_W-1:0] aoa_fe_b_q0;
  wire [SAMPLE_W-1:0] aoa_fe_b_i1;
  wire [SAMPLE_W-1:0] aoa_fe_b_q1;
  wire [TIME_W-1:0] aoa_fe_time;
  wire [TIME_W-1:0] sys_time;

  // acquisition
  wire aoa_acq_period_start;
  wire aoa_acq_period_lane;
  wire [1:0] aoa_acq_slip;
  wire aoa_acq_stop;
  wire aoa_acq_judge;
  wire [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  wire aoa_acq_judge_last;
  wire aoa_acq_end;
  wire [RES_STATUS_W-1:0] aoa_acq_end_status;
  wire [SYM_COUNT_W-1:0] aoa_acq_symbols;
  wire [TIME_W-1:0] aoa_acq_base_time;
  wire [TIME_W-1:0] aoa_acq_marker_time;
  wire [AOA_DRIFT_W-1:0] aoa_acq_drift;
  wire [AOA_SLIP_START_W-1:0] aoa_acq_slip_start;
  wire aoa_acq_busy;
  wire [ACQ_STATE_W-1:0] aoa_acq_state;
  wire aoa_acq_dc_freeze;

  // tap correlators
  wire aoa_taps_close;
  wire [SYM_COUNT_W-1:0] aoa_taps_period;
  wire [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  wire [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_a;
  wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_b;

  // cross products
  wire aoa_xprod_done;
  wire aoa_xprod_sat;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;
  wire [AOA_FLOOR_W-1:0] aoa_xprod_noise;

  // angle and calibration
  wire [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;
  wire aoa_result_push;
  wire [AOA_ENTRY_W-1:0] aoa_result_entry;
  wire [1:0] aoa_cal_state;
  wire [AOA_CAL_COUNT_W-1:0] aoa_cal_count;
  wire aoa_cal_done;
  wire [AOA_PHASE_W-1:0] aoa_cal_offset;

  // host configuration
  wire cfg_rx_enable;
  wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  wire [FACTOR_W-1:0] cfg_det_factor;
  wire [AOA_ACQ_CFG0_DET_SYMBOLS_W-1:0] cfg_det_symbols;
  wire [AOA_ACQ_CFG0_CFO_SYMBOLS_W-1:0] cfg_cfo_symbols;
  wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  wire [FACTOR_W-1:0] cfg_marker_frac;
  wire [SYM_COUNT_W-1:0] cfg_min_symbols;
  wire [FACTOR_W-1:0] cfg_noise_factor;
  wire [FACTOR_W-1:0] cfg_peak_frac;
  wire [AOA_PHASE_W-1:0] cfg_span_lo;
  wire [AOA_PHASE_W-1:0] cfg_span_hi;
  wire [AOA_PHASE_W-1:0] cfg_offset;
  wire [AOA_TABLE_W-1:0] cfg_table;
  wire [AOA_PHASE_W-1:0] cfg_cal_expect;
  wire [AOA_CAL_FRAMES_W-1:0] cfg_cal_frames;

  // host requests
  wire [TAG_W-1:0] host_tag;
  wire [CODE_W-1:0] host_code;
  wire host_rx_reset;
  // The result FIFO lives in the host, so its flush stays there.
  // verilator lint_off UNUSEDSIGNAL
  wire host_fifo_flush;
  // verilator lint_on UNUSEDSIGNAL
  wire host_cal_start;
  wire host_cal_abort;
  wire host_tb_load;
  wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  // A build whose products need more multipliers than the limit finds no
  // module here and stops elaboration.
  generate
    if (AOA_MULTIPLIERS > AOA_MUL_MAX) begin : g_refused
      sfu_aoa_too_many_multipliers u_too_many_multipliers ();
    end
  endgenerate

  sfu_reset_sync u_reset_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  sfu_aoa_fe u_fe (
      .clk(clk),
      .rst_n(rst_sync_n),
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

  sfu_aoa_acq #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_acq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .aoa_fe_a_i0(aoa_fe_a_i0),
      .aoa_fe_a_q0(aoa_fe_a_q0),
      .aoa_fe_a_i1(aoa_fe_a_i1),
      .aoa_fe_a_q1(aoa_fe_a_q1),
      .aoa_fe_time(aoa_fe_time),
      .rx_suspend(rx_suspend),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_min_symbols(cfg_min_symbols),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_result_push(aoa_result_push),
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

  sfu_aoa_taps #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_sync_n),
      .aoa_fe_a_i0(aoa_fe_a_i0),
      .aoa_fe_a_q0(aoa_fe_a_q0),
      .aoa_fe_a_i1(aoa_fe_a_i1),
      .aoa_fe_a_q1(aoa_fe_a_q1),
      .aoa_fe_b_i0(aoa_fe_b_i0),
      .aoa_fe_b_q0(aoa_fe_b_q0),
      .aoa_fe_b_i1(aoa_fe_b_i1),
      .aoa_fe_b_q1(aoa_fe_b_q1),
      .host_code(host_code),
      .aoa_acq_period_start(aoa_acq_period_start),
      .aoa_acq_period_lane(aoa_acq_period_lane),
      .aoa_acq_slip(aoa_acq_slip),
      .aoa_acq_stop(aoa_acq_stop),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_taps_hold_a(aoa_taps_hold_a),
      .aoa_taps_hold_b(aoa_taps_hold_b),
      .aoa_taps_noise_a(aoa_taps_noise_a),
      .aoa_taps_noise_b(aoa_taps_noise_b)
  );

  sfu_aoa_xprod #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_xprod (
      .clk(clk),
      .rst_n(rst_sync_n),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_taps_hold_a(aoa_taps_hold_a),
      .aoa_taps_hold_b(aoa_taps_hold_b),
      .aoa_taps_noise_a(aoa_taps_noise_a),
      .aoa_taps_noise_b(aoa_taps_noise_b),
      .aoa_acq_judge(aoa_acq_judge),
      .aoa_acq_judge_period(aoa_acq_judge_period),
      .aoa_acq_judge_last(aoa_acq_judge_last),
      .aoa_acq_end(aoa_acq_end),
      .aoa_acq_end_status(aoa_acq_end_status),
      .aoa_angle_rd_tap(aoa_angle_rd_tap),
      .aoa_xprod_done(aoa_xprod_done),
      .aoa_xprod_sat(aoa_xprod_sat),
      .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
      .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
      .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
      .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
      .aoa_xprod_noise(aoa_xprod_noise)
  );

  sfu_aoa_angle #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_angle (
      .clk(clk),
      .rst_n(rst_sync_n),
      .aoa_acq_end(aoa_acq_end),
      .aoa_acq_end_status(aoa_acq_end_status),
      .aoa_acq_symbols(aoa_acq_symbols),
      .aoa_acq_base_time(aoa_acq_base_time),
      .aoa_acq_marker_time(aoa_acq_marker_time),
      .aoa_acq_drift(aoa_acq_drift),
      .aoa_acq_slip_start(aoa_acq_slip_start),
      .aoa_xprod_done(aoa_xprod_done),
      .aoa_xprod_sat(aoa_xprod_sat),
      .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
      .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
      .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
      .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
      .aoa_xprod_noise(aoa_xprod_noise),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_span_lo(cfg_span_lo),
      .cfg_span_hi(cfg_span_hi),
      .cfg_offset(cfg_offset),
      .cfg_table(cfg_table),
      .cfg_cal_expect(cfg_cal_expect),
      .cfg_cal_frames(cfg_cal_frames),
      .host_tag(host_tag),
      .host_rx_reset(host_rx_reset),
      .host_cal_start(host_cal_start),
      .host_cal_abort(host_cal_abort),
      .aoa_angle_rd_tap(aoa_angle_rd_tap),
      .aoa_result_push(aoa_result_push),
      .aoa_result_entry(aoa_result_entry),
      .aoa_cal_state(aoa_cal_state),
      .aoa_cal_count(aoa_cal_count),
      .aoa_cal_done(aoa_cal_done),
      .aoa_cal_offset(aoa_cal_offset)
  );

  sfu_aoa_host #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_host (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .sys_time(sys_time),
      .aoa_acq_state(aoa_acq_state),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_result_push(aoa_result_push),
      .aoa_result_entry(aoa_result_entry),
      .aoa_cal_state(aoa_cal_state),
      .aoa_cal_count(aoa_cal_count),
      .aoa_cal_done(aoa_cal_done),
      .aoa_cal_offset(aoa_cal_offset),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_min_symbols(cfg_min_symbols),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_span_lo(cfg_span_lo),
      .cfg_span_hi(cfg_span_hi),
      .cfg_offset(cfg_offset),
      .cfg_table(cfg_table),
      .cfg_cal_expect(cfg_cal_expect),
      .cfg_cal_frames(cfg_cal_frames),
      .host_tag(host_tag),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .host_fifo_flush(host_fifo_flush),
      .host_cal_start(host_cal_start),
      .host_cal_abort(host_cal_abort),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value)
  );

endmodule
