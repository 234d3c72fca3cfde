// Host interface: APB4 registers, code, result FIFO, interrupts and the
// AXI4-Stream CIR readout.

module sfu_host #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20,
    parameter FIFO_DEPTH = 16
) (
    clk,
    rst_n,

    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,

    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tuser,

    irq,

    sys_time,
    fe_nco_word,
    fpd_peak_mag,
    fpd_peak_index,

    cfg_rx_enable,
    cfg_dc_shift,
    cfg_gain,
    cfg_det_factor,
    cfg_det_symbols,
    cfg_cfo_symbols,
    cfg_drift_ratio,
    cfg_acc_symbols,
    cfg_min_acc,
    cfg_marker_frac,
    cfg_guard,
    cfg_noise_factor,
    cfg_peak_frac,
    cfg_search_back,
    cfg_ant_delay_rx,
    cfg_ant_delay_tx,
    cfg_turnaround,
    cfg_trk_alpha,
    cfg_trk_beta,
    cfg_trk_dt_limit,

    host_code,
    host_code_commit,
    host_rx_reset,
    host_tx_abort,
    host_trk_clear,
    host_tb_load,
    host_tb_load_value,
    host_rx_tag_load,
    host_rx_tag_value,
    host_tx_req,
    host_tx_time,
    host_tx_symbols,
    host_tx_tag,

    host_cmd_valid,
    rng_cmd_ready,
    host_cmd_type,
    host_cmd_ctrl,
    host_cmd_mask,
    host_cmd_poll_tag,
    host_cmd_reply_tag,
    host_cmd_final_tag,
    host_cmd_rx1,
    host_cmd_tx2,
    host_cmd_rx3,
    host_cmd_tp,

    acq_state,
    acq_busy,
    fft_busy,
    fft_spectrum_busy,
    fft_mem_request,
    fft_cir_scale,
    fft_cir_sat,
    fpd_busy,
    tsu_tx_pending,
    tsu_tx_active,
    trk_busy,

    tsu_rx_result_valid,
    tsu_rx_result_cir,
    tsu_rx_result_entry,
    tsu_tx_result_valid,
    tsu_tx_result_entry,
    trk_result_valid,
    trk_result_entry,

    host_readout_busy,
    host_cir_rd_en,
    host_cir_rd_group,
    cir_rd_data
);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_regs.vh"
  `include "sfu_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  // protection attributes carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_PROT_W-1:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // AXI4-Stream CIR readout
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AXIS_DATA_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire [AXIS_USER_W-1:0] m_axis_tuser;

  output wire irq;

  // time and carrier
  input wire [TIME_W-1:0] sys_time;
  input wire [NCO_W-1:0] fe_nco_word;
  input wire [PEAK_W-1:0] fpd_peak_mag;
  input wire [INDEX_W-1:0] fpd_peak_index;

  // configuration
  output wire cfg_rx_enable;
  output wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  output wire [GAIN_W-1:0] cfg_gain;
  output wire [FACTOR_W-1:0] cfg_det_factor;
  output wire [ACQ_CFG0_DET_SYMBOLS_W-1:0] cfg_det_symbols;
  output wire [ACQ_CFG0_CFO_SYMBOLS_W-1:0] cfg_cfo_symbols;
  output wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output wire [SYM_COUNT_W-1:0] cfg_acc_symbols;
  output wire [SYM_COUNT_W-1:0] cfg_min_acc;
  output wire [FACTOR_W-1:0] cfg_marker_frac;
  output wire [INDEX_W-1:0] cfg_guard;
  output wire [FACTOR_W-1:0] cfg_noise_factor;
  output wire [FACTOR_W-1:0] cfg_peak_frac;
  output wire [INDEX_W-1:0] cfg_search_back;
  output wire [ANT_DELAY_W-1:0] cfg_ant_delay_rx;
  output wire [ANT_DELAY_W-1:0] cfg_ant_delay_tx;
  output wire [TURNAROUND_W-1:0] cfg_turnaround;
  output wire [TRK_GAIN_W-1:0] cfg_trk_alpha;
  output wire [TRK_GAIN_W-1:0] cfg_trk_beta;
  output wire [DT_LIMIT_W-1:0] cfg_trk_dt_limit;

  // code and requests
  output wire [CODE_W-1:0] host_code;
  output wire host_code_commit;
  output wire host_rx_reset;
  output wire host_tx_abort;
  output wire [CTRL_COUNT-1:0] host_trk_clear;
  output wire host_tb_load;
  output wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  output wire host_rx_tag_load;
  output wire [TAG_W-1:0] host_rx_tag_value;
  output wire host_tx_req;
  output wire [TIME_W-1:0] host_tx_time;
  output wire [SYM_COUNT_W-1:0] host_tx_symbols;
  output wire [TAG_W-1:0] host_tx_tag;

  // command stream to ranging
  output wire host_cmd_valid;
  input wire rng_cmd_ready;
  output wire host_cmd_type;
  output wire [CTRL_ID_W-1:0] host_cmd_ctrl;
  output wire [CTRL_COUNT-1:0] host_cmd_mask;
  output wire [TAG_W-1:0] host_cmd_poll_tag;
  output wire [TAG_W-1:0] host_cmd_reply_tag;
  output wire [TAG_W-1:0] host_cmd_final_tag;
  output wire [TIME_W-1:0] host_cmd_rx1;
  output wire [TIME_W-1:0] host_cmd_tx2;
  output wire [TIME_W-1:0] host_cmd_rx3;
  output wire [TIME_W-1:0] host_cmd_tp;

  // unit status
  input wire [ACQ_STATE_W-1:0] acq_state;
  input wire acq_busy;
  input wire fft_busy;
  input wire fft_spectrum_busy;
  input wire fft_mem_request;
  input wire [CIR_SCALE_W-1:0] fft_cir_scale;
  input wire fft_cir_sat;
  input wire fpd_busy;
  input wire tsu_tx_pending;
  input wire tsu_tx_active;
  input wire trk_busy;

  // results
  input wire tsu_rx_result_valid;
  input wire tsu_rx_result_cir;
  input wire [ENTRY_W-1:0] tsu_rx_result_entry;
  input wire tsu_tx_result_valid;
  input wire [ENTRY_W-1:0] tsu_tx_result_entry;
  input wire trk_result_valid;
  input wire [ENTRY_W-1:0] trk_result_entry;

  // CIR memory
  output wire host_readout_busy;
  output wire host_cir_rd_en;
  output wire [GROUP_W-1:0] host_cir_rd_group;
  input wire [BANKS*CIR_WORD_W-1:0] cir_rd_data;

  wire cfg_cir_capture;
  wire [ENTRY_W-1:0] host_fifo_head;
  wire [FIFO_STATUS_LEVEL_W-1:0] host_fifo_level;
  wire host_fifo_empty;
  wire host_fifo_full;
  wire host_fifo_overflow;
  wire host_fifo_pop;
  wire host_fifo_flush;
  wire host_fifo_overflow_clear;
  wire host_fifo_accept_rx;
  wire host_fifo_accept_tx;
  wire host_fifo_accept_trk;
  wire host_fifo_accept_error;
  wire host_fifo_drop;
  wire host_rdo_active;
  wire host_rdo_truncated;
  reg host_fft_busy_q;
  wire host_engine_busy;

  // engine to detector hand-over
  // The engine lowers fft_busy in the cycle in which it hands the CIR to
  // the detector with fft_cir_done, and fpd_busy rises only in the next
  // cycle. For the code guard and STATUS[4] we keep the engine busy for
  // that one cycle, from a register of fft_busy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fft_busy_q <= 1'b0;
    end else begin
      host_fft_busy_q <= fft_busy;
    end
  end

  assign host_engine_busy = fft_busy | host_fft_busy_q;

  // a result with a nonzero status that found a slot
  assign host_fifo_accept_error =
      (host_fifo_accept_rx && (tsu_rx_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] != ST_OK)) ||
      (host_fifo_accept_tx && (tsu_tx_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] != ST_OK)) ||
      (host_fifo_accept_trk && (trk_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] != ST_OK));

  sfu_host_apb #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .sys_time(sys_time),
      .fe_nco_word(fe_nco_word),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .fft_busy(host_engine_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fpd_busy(fpd_busy),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .trk_busy(trk_busy),
      .host_rdo_active(host_rdo_active),
      .host_fifo_accept_rx(host_fifo_accept_rx),
      .host_fifo_accept_tx(host_fifo_accept_tx),
      .host_fifo_accept_trk(host_fifo_accept_trk),
      .host_fifo_accept_error(host_fifo_accept_error),
      .host_fifo_drop(host_fifo_drop),
      .host_rdo_truncated(host_rdo_truncated),
      .irq(irq),
      .host_fifo_head(host_fifo_head),
      .host_fifo_level(host_fifo_level),
      .host_fifo_empty(host_fifo_empty),
      .host_fifo_full(host_fifo_full),
      .host_fifo_overflow(host_fifo_overflow),
      .host_fifo_pop(host_fifo_pop),
      .host_fifo_flush(host_fifo_flush),
      .host_fifo_overflow_clear(host_fifo_overflow_clear),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_cir_capture(cfg_cir_capture),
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
      .host_cmd_tp(host_cmd_tp)
  );

  sfu_host_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .host_fifo_push_rx(tsu_rx_result_valid),
      .host_fifo_entry_rx(tsu_rx_result_entry),
      .host_fifo_push_tx(tsu_tx_result_valid),
      .host_fifo_entry_tx(tsu_tx_result_entry),
      .host_fifo_push_trk(trk_result_valid),
      .host_fifo_entry_trk(trk_result_entry),
      .host_fifo_pop(host_fifo_pop),
      .host_fifo_flush(host_fifo_flush),
      .host_fifo_overflow_clear(host_fifo_overflow_clear),
      .host_fifo_head(host_fifo_head),
      .host_fifo_level(host_fifo_level),
      .host_fifo_empty(host_fifo_empty),
      .host_fifo_full(host_fifo_full),
      .host_fifo_overflow(host_fifo_overflow),
      .host_fifo_accept_rx(host_fifo_accept_rx),
      .host_fifo_accept_tx(host_fifo_accept_tx),
      .host_fifo_accept_trk(host_fifo_accept_trk),
      .host_fifo_drop(host_fifo_drop)
  );

  sfu_host_readout #(
      .FFT_N(FFT_N)
  ) u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_cir_capture(cfg_cir_capture),
      .host_rx_reset(host_rx_reset),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_cir(tsu_rx_result_cir),
      .tsu_rx_result_tag(tsu_rx_result_entry[ENTRY_TAG_LSB+:TAG_W]),
      .tsu_rx_result_status(tsu_rx_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W]),
      .fft_cir_scale(fft_cir_scale),
      .fft_cir_sat(fft_cir_sat),
      .tsu_rx_result_acc_sat(tsu_rx_result_entry[ENTRY_ACC_SAT_BIT]),
      .fft_mem_request(fft_mem_request),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fpd_busy(fpd_busy),
      .host_readout_busy(host_readout_busy),
      .host_cir_rd_en(host_cir_rd_en),
      .host_cir_rd_group(host_cir_rd_group),
      .cir_rd_data(cir_rd_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .host_rdo_active(host_rdo_active),
      .host_rdo_truncated(host_rdo_truncated)
  );

endmodule
