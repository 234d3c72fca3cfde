// Starfruit-UWB ranging baseband.
// Samples flow from the front end through acquisition, the correlation
// engine and the first-path detector to the timestamp unit, and host
// ranging commands flow through the ranging unit into the tracker. The
// host interface owns the registers, the code, the result FIFO and the
// CIR stream. Every unit runs on clk with the synchronized reset.

module sfu_top #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20,
    parameter FIFO_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // ADC
    input wire adc_valid,
    input wire [7:0] adc_i0,
    input wire [7:0] adc_q0,
    input wire [7:0] adc_i1,
    input wire [7:0] adc_q1,

    // DAC-side pulse shaper
    output wire dac_pulse_valid,
    output wire dac_pulse_lane,
    output wire dac_pulse_neg,
    output wire [5:0] dac_fine_delay,
    output wire dac_tx_active,
    output wire dac_payload_start,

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

    // AXI4-Stream CIR readout
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire m_axis_tlast,
    output wire [1:0] m_axis_tuser,

    output wire irq
);

  // Each unit uses only some of the shared constants.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  // verilator lint_on UNUSEDPARAM

  wire rst_sync_n;

  // time
  wire [TIME_W-1:0] sys_time;
  wire [TIME_W-1:0] fe_time;

  // front end samples
  wire fe_valid;
  wire [SAMPLE_W-1:0] fe_i0;
  wire [SAMPLE_W-1:0] fe_q0;
  wire [SAMPLE_W-1:0] fe_i1;
  wire [SAMPLE_W-1:0] fe_q1;
  wire [NCO_W-1:0] fe_nco_word;

  // host configuration
  wire cfg_rx_enable;
  wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  wire [GAIN_W-1:0] cfg_gain;
  wire [FACTOR_W-1:0] cfg_det_factor;
  wire [3:0] cfg_det_symbols;
  wire [3:0] cfg_cfo_symbols;
  wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  wire [SYM_COUNT_W-1:0] cfg_acc_symbols;
  wire [SYM_COUNT_W-1:0] cfg_min_acc;
  wire [FACTOR_W-1:0] cfg_marker_frac;
  wire [INDEX_W-1:0] cfg_guard;
  wire [FACTOR_W-1:0] cfg_noise_factor;
  wire [FACTOR_W-1:0] cfg_peak_frac;
  wire [INDEX_W-1:0] cfg_search_back;
  wire [ANT_DELAY_W-1:0] cfg_ant_delay_rx;
  wire [ANT_DELAY_W-1:0] cfg_ant_delay_tx;
  wire [TURNAROUND_W-1:0] cfg_turnaround;
  wire [TRK_GAIN_W-1:0] cfg_trk_alpha;
  wire [TRK_GAIN_W-1:0] cfg_trk_beta;
  wire [DT_LIMIT_W-1:0] cfg_trk_dt_limit;

  // host requests
  wire [CODE_W-1:0] host_code;
  wire host_code_commit;
  wire host_rx_reset;
  wire host_tx_abort;
  wire [CTRL_COUNT-1:0] host_trk_clear;
  wire host_tb_load;
  wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  wire host_rx_tag_load;
  wire [TAG_W-1:0] host_rx_tag_value;
  wire host_tx_req;
  wire [TIME_W-1:0] host_tx_time;
  wire [SYM_COUNT_W-1:0] host_tx_symbols;
  wire [TAG_W-1:0] host_tx_tag;

  // command stream to ranging
  wire host_cmd_valid;
  wire rng_cmd_ready;
  wire host_cmd_type;
  wire [CTRL_ID_W-1:0] host_cmd_ctrl;
  wire [CTRL_COUNT-1:0] host_cmd_mask;
  wire [TAG_W-1:0] host_cmd_poll_tag;
  wire [TAG_W-1:0] host_cmd_reply_tag;
  wire [TAG_W-1:0] host_cmd_final_tag;
  wire [TIME_W-1:0] host_cmd_rx1;
  wire [TIME_W-1:0] host_cmd_tx2;
  wire [TIME_W-1:0] host_cmd_rx3;
  wire [TIME_W-1:0] host_cmd_tp;

  // acquisition
  wire acq_dc_freeze;
  wire acq_nco_clear;
  wire acq_nco_add;
  wire [NCO_W-1:0] acq_nco_step;
  wire [ACQ_STATE_W-1:0] acq_state;
  wire acq_busy;
  wire acq_acc_ready;
  wire [SYM_COUNT_W-1:0] acq_acc_count;
  wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;
  wire acq_frame_done;
  wire [RES_STATUS_W-1:0] acq_frame_status;
  wire [TIME_W-1:0] acq_b0_time;
  wire [SYM_COUNT_W-1:0] acq_marker_symbol;
  wire [SLIP_SUM_W-1:0] acq_slip_sum;
  wire acq_acc_sat;

  // correlation engine
  wire fft_acc_rd_en;
  wire [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  wire fft_acc_release;
  wire fft_busy;
  wire fft_spectrum_busy;
  wire fft_mem_request;
  wire fft_cir_done;
  wire [CIR_SCALE_W-1:0] fft_cir_scale;
  wire fft_cir_sat;
  wire [BANKS*CIR_WORD_W-1:0] cir_rd_data;
  wire cir_rd_en;
  wire [GROUP_W-1:0] cir_rd_group;

  // first-path detector
  wire fpd_busy;
  wire fpd_cir_rd_en;
  wire [GROUP_W-1:0] fpd_cir_rd_group;
  wire fpd_done;
  wire fpd_found;
  wire [POS_W-1:0] fpd_first_path;
  wire [PEAK_W-1:0] fpd_peak_mag;
  wire [INDEX_W-1:0] fpd_peak_index;

  // timestamp unit
  wire tsu_rx_suspend;
  wire tsu_tx_pending;
  wire tsu_tx_active;
  wire tsu_rx_result_valid;
  wire tsu_rx_result_cir;
  wire [ENTRY_W-1:0] tsu_rx_result_entry;
  wire tsu_tx_result_valid;
  wire [ENTRY_W-1:0] tsu_tx_result_entry;
  wire [TIME_W-1:0] tsu_lookup_tx1_time;
  wire tsu_lookup_tx1_hit;
  wire [TIME_W-1:0] tsu_lookup_rx2_time;
  wire [DRIFT2_W-1:0] tsu_lookup_rx2_drift2;
  wire tsu_lookup_rx2_hit;
  wire [TIME_W-1:0] tsu_lookup_tx3_time;
  wire tsu_lookup_tx3_hit;

  // ranging
  wire rng_lookup_valid;
  wire [TAG_W-1:0] rng_lookup_tx1_tag;
  wire [TAG_W-1:0] rng_lookup_rx2_tag;
  wire [TAG_W-1:0] rng_lookup_tx3_tag;
  wire rng_out_valid;
  wire trk_in_ready;
  wire rng_out_type;
  wire [RES_STATUS_W-1:0] rng_out_status;
  wire [CTRL_ID_W-1:0] rng_out_ctrl;
  wire [CTRL_COUNT-1:0] rng_out_mask;
  wire [TAG_W-1:0] rng_out_tag;
  wire [TOF_W-1:0] rng_out_tof;
  wire [TIME_W-1:0] rng_out_tk;
  wire [TIME_W-1:0] rng_out_tp;

  // tracker
  wire trk_result_valid;
  wire [ENTRY_W-1:0] trk_result_entry;
  wire trk_busy;

  // host CIR readout
  wire host_readout_busy;
  wire host_cir_rd_en;
  wire [GROUP_W-1:0] host_cir_rd_group;

  // the detector owns the CIR read port until it is done
  assign cir_rd_en = fpd_busy ? fpd_cir_rd_en : host_cir_rd_en;
  assign cir_rd_group = fpd_busy ? fpd_cir_rd_group : host_cir_rd_group;

  sfu_reset_sync u_reset_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  sfu_fe #(
      .FFT_N(FFT_N)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .adc_valid(adc_valid),
      .adc_i0(adc_i0),
      .adc_q0(adc_q0),
      .adc_i1(adc_i1),
      .adc_q1(adc_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_gain(cfg_gain),
      .acq_dc_freeze(acq_dc_freeze),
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

  sfu_acq #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_acq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fe_valid(fe_valid),
      .fe_i0(fe_i0),
      .fe_q0(fe_q0),
      .fe_i1(fe_i1),
      .fe_q1(fe_q1),
      .fe_time(fe_time),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acc_symbols(cfg_acc_symbols),
      .cfg_min_acc(cfg_min_acc),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_guard(cfg_guard),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .tsu_rx_suspend(tsu_rx_suspend),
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
      .acq_acc_count(acq_acc_count),
      .acq_acc_sat(acq_acc_sat),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .fft_acc_release(fft_acc_release)
  );

  sfu_fft #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_sync_n),
      .host_code(host_code),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .acq_acc_ready(acq_acc_ready),
      .acq_acc_count(acq_acc_count),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .fft_acc_release(fft_acc_release),
      .fpd_busy(fpd_busy),
      .host_readout_busy(host_readout_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fft_mem_request(fft_mem_request),
      .fft_cir_done(fft_cir_done),
      .fft_cir_scale(fft_cir_scale),
      .fft_cir_sat(fft_cir_sat),
      .cir_rd_en(cir_rd_en),
      .cir_rd_group(cir_rd_group),
      .cir_rd_data(cir_rd_data)
  );

  sfu_fpd #(
      .FFT_N(FFT_N)
  ) u_fpd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_search_back(cfg_search_back),
      .host_rx_reset(host_rx_reset),
      .fft_cir_done(fft_cir_done),
      .fpd_cir_rd_en(fpd_cir_rd_en),
      .fpd_cir_rd_group(fpd_cir_rd_group),
      .cir_rd_data(cir_rd_data),
      .fpd_busy(fpd_busy),
      .fpd_done(fpd_done),
      .fpd_found(fpd_found),
      .fpd_first_path(fpd_first_path),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index)
  );

  sfu_tsu #(
      .FFT_N(FFT_N)
  ) u_tsu (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sys_time(sys_time),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_ant_delay_rx(cfg_ant_delay_rx),
      .cfg_ant_delay_tx(cfg_ant_delay_tx),
      .cfg_turnaround(cfg_turnaround),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .host_tx_abort(host_tx_abort),
      .host_rx_tag_load(host_rx_tag_load),
      .host_rx_tag_value(host_rx_tag_value),
      .host_tx_req(host_tx_req),
      .host_tx_time(host_tx_time),
      .host_tx_symbols(host_tx_symbols),
      .host_tx_tag(host_tx_tag),
      .acq_frame_done(acq_frame_done),
      .acq_frame_status(acq_frame_status),
      .acq_b0_time(acq_b0_time),
      .acq_marker_symbol(acq_marker_symbol),
      .acq_acc_count(acq_acc_count),
      .acq_acc_sat(acq_acc_sat),
      .acq_slip_sum(acq_slip_sum),
      .fpd_done(fpd_done),
      .fpd_found(fpd_found),
      .fpd_first_path(fpd_first_path),
      .fpd_peak_mag(fpd_peak_mag),
      .tsu_rx_suspend(tsu_rx_suspend),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .dac_pulse_valid(dac_pulse_valid),
      .dac_pulse_lane(dac_pulse_lane),
      .dac_pulse_neg(dac_pulse_neg),
      .dac_fine_delay(dac_fine_delay),
      .dac_tx_active(dac_tx_active),
      .dac_payload_start(dac_payload_start),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_cir(tsu_rx_result_cir),
      .tsu_rx_result_entry(tsu_rx_result_entry),
      .tsu_tx_result_valid(tsu_tx_result_valid),
      .tsu_tx_result_entry(tsu_tx_result_entry),
      .rng_lookup_valid(rng_lookup_valid),
      .rng_lookup_tx1_tag(rng_lookup_tx1_tag),
      .rng_lookup_rx2_tag(rng_lookup_rx2_tag),
      .rng_lookup_tx3_tag(rng_lookup_tx3_tag),
      .tsu_lookup_tx1_time(tsu_lookup_tx1_time),
      .tsu_lookup_tx1_hit(tsu_lookup_tx1_hit),
      .tsu_lookup_rx2_time(tsu_lookup_rx2_time),
      .tsu_lookup_rx2_drift2(tsu_lookup_rx2_drift2),
      .tsu_lookup_rx2_hit(tsu_lookup_rx2_hit),
      .tsu_lookup_tx3_time(tsu_lookup_tx3_time),
      .tsu_lookup_tx3_hit(tsu_lookup_tx3_hit)
  );

  sfu_rng #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT)
  ) u_rng (
      .clk(clk),
      .rst_n(rst_sync_n),
      .host_cmd_valid(host_cmd_valid),
      .rng_cmd_ready(rng_cmd_ready),
      .host_cmd_type(host_cmd_type),
      .host_cmd_ctrl(host_cmd_ctrl),
      .host_cmd_mask(host_cmd_mask),
      .host_cmd_poll_tag(host_cmd_poll_tag),
      .host_cmd_reply_tag(host_cmd_reply_tag),
      .host_cmd_final_tag(host_cmd_final_tag),
      .host_cmd_rx1(host_cmd_rx1),
      .host_cmd_tx2(host_cmd_tx2),
      .host_cmd_rx3(host_cmd_rx3),
      .host_cmd_tp(host_cmd_tp),
      .rng_lookup_valid(rng_lookup_valid),
      .rng_lookup_tx1_tag(rng_lookup_tx1_tag),
      .rng_lookup_rx2_tag(rng_lookup_rx2_tag),
      .rng_lookup_tx3_tag(rng_lookup_tx3_tag),
      .tsu_lookup_tx1_time(tsu_lookup_tx1_time),
      .tsu_lookup_tx1_hit(tsu_lookup_tx1_hit),
      .tsu_lookup_rx2_time(tsu_lookup_rx2_time),
      .tsu_lookup_rx2_drift2(tsu_lookup_rx2_drift2),
      .tsu_lookup_rx2_hit(tsu_lookup_rx2_hit),
      .tsu_lookup_tx3_time(tsu_lookup_tx3_time),
      .tsu_lookup_tx3_hit(tsu_lookup_tx3_hit),
      .rng_out_valid(rng_out_valid),
      .trk_in_ready(trk_in_ready),
      .rng_out_type(rng_out_type),
      .rng_out_status(rng_out_status),
      .rng_out_ctrl(rng_out_ctrl),
      .rng_out_mask(rng_out_mask),
      .rng_out_tag(rng_out_tag),
      .rng_out_tof(rng_out_tof),
      .rng_out_tk(rng_out_tk),
      .rng_out_tp(rng_out_tp)
  );

  sfu_trk #(
      .CTRL_COUNT(CTRL_COUNT)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sys_time(sys_time),
      .cfg_trk_alpha(cfg_trk_alpha),
      .cfg_trk_beta(cfg_trk_beta),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .host_trk_clear(host_trk_clear),
      .rng_out_valid(rng_out_valid),
      .trk_in_ready(trk_in_ready),
      .rng_out_type(rng_out_type),
      .rng_out_status(rng_out_status),
      .rng_out_ctrl(rng_out_ctrl),
      .rng_out_mask(rng_out_mask),
      .rng_out_tag(rng_out_tag),
      .rng_out_tof(rng_out_tof),
      .rng_out_tk(rng_out_tk),
      .rng_out_tp(rng_out_tp),
      .trk_result_valid(trk_result_valid),
      .trk_result_entry(trk_result_entry),
      .trk_busy(trk_busy)
  );

  sfu_host #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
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
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq),
      .sys_time(sys_time),
      .fe_nco_word(fe_nco_word),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_gain(cfg_gain),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acc_symbols(cfg_acc_symbols),
      .cfg_min_acc(cfg_min_acc),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_guard(cfg_guard),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_search_back(cfg_search_back),
      .cfg_ant_delay_rx(cfg_ant_delay_rx),
      .cfg_ant_delay_tx(cfg_ant_delay_tx),
      .cfg_turnaround(cfg_turnaround),
      .cfg_trk_alpha(cfg_trk_alpha),
      .cfg_trk_beta(cfg_trk_beta),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .host_code(host_code),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .host_tx_abort(host_tx_abort),
      .host_trk_clear(host_trk_clear),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .host_rx_tag_load(host_rx_tag_load),
      .host_rx_tag_value(host_rx_tag_value),
      .host_tx_req(host_tx_req),
      .host_tx_time(host_tx_time),
      .host_tx_symbols(host_tx_symbols),
      .host_tx_tag(host_tx_tag),
      .host_cmd_valid(host_cmd_valid),
      .rng_cmd_ready(rng_cmd_ready),
      .host_cmd_type(host_cmd_type),
      .host_cmd_ctrl(host_cmd_ctrl),
      .host_cmd_mask(host_cmd_mask),
      .host_cmd_poll_tag(host_cmd_poll_tag),
      .host_cmd_reply_tag(host_cmd_reply_tag),
      .host_cmd_final_tag(host_cmd_final_tag),
      .host_cmd_rx1(host_cmd_rx1),
      .host_cmd_tx2(host_cmd_tx2),
      .host_cmd_rx3(host_cmd_rx3),
      .host_cmd_tp(host_cmd_tp),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fft_mem_request(fft_mem_request),
      .fft_cir_scale(fft_cir_scale),
      .fft_cir_sat(fft_cir_sat),
      .fpd_busy(fpd_busy),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .trk_busy(trk_busy),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_cir(tsu_rx_result_cir),
      .tsu_rx_result_entry(tsu_rx_result_entry),
      .tsu_tx_result_valid(tsu_tx_result_valid),
      .tsu_tx_result_entry(tsu_tx_result_entry),
      .trk_result_valid(trk_result_valid),
      .trk_result_entry(trk_result_entry),
      .host_readout_busy(host_readout_busy),
      .host_cir_rd_en(host_cir_rd_en),
      .host_cir_rd_group(host_cir_rd_group),
      .cir_rd_data(cir_rd_data)
  );

endmodule
