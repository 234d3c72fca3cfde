// APB4 register file of the host interface, wiring only.
// The transfer registers and the address decode, the read path, the
// configuration registers and the requests with the command register are
// modules of their own. The access phase decodes from flops what the setup
// phase presented. Reads return the register value in the access cycle, and
// writes, pulses and errors take effect at the edge that completes it.

module sfu_host_apb #(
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
    prdata,
    pready,
    pslverr,

    sys_time,
    fe_nco_word,
    fpd_peak_mag,
    fpd_peak_index,
    acq_state,
    acq_busy,
    fft_busy,
    fft_spectrum_busy,
    fpd_busy,
    tsu_tx_pending,
    tsu_tx_active,
    trk_busy,
    host_rdo_active,

    host_fifo_accept_rx,
    host_fifo_accept_tx,
    host_fifo_accept_trk,
    host_fifo_accept_error,
    host_fifo_drop,
    host_rdo_truncated,
    irq,

    host_fifo_head,
    host_fifo_level,
    host_fifo_empty,
    host_fifo_full,
    host_fifo_overflow,
    host_fifo_pop,
    host_fifo_flush,
    host_fifo_overflow_clear,

    cfg_rx_enable,
    cfg_cir_capture,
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
    host_cmd_tp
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
  // registers are word aligned, so the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // status
  input wire [TIME_W-1:0] sys_time;
  input wire [NCO_W-1:0] fe_nco_word;
  input wire [PEAK_W-1:0] fpd_peak_mag;
  input wire [INDEX_W-1:0] fpd_peak_index;
  input wire [ACQ_STATE_W-1:0] acq_state;
  input wire acq_busy;
  input wire fft_busy;
  input wire fft_spectrum_busy;
  input wire fpd_busy;
  input wire tsu_tx_pending;
  input wire tsu_tx_active;
  input wire trk_busy;
  input wire host_rdo_active;

  // interrupt events
  input wire host_fifo_accept_rx;
  input wire host_fifo_accept_tx;
  input wire host_fifo_accept_trk;
  input wire host_fifo_accept_error;
  input wire host_fifo_drop;
  input wire host_rdo_truncated;
  output wire irq;

  // result FIFO
  input wire [ENTRY_W-1:0] host_fifo_head;
  input wire [FIFO_STATUS_LEVEL_W-1:0] host_fifo_level;
  input wire host_fifo_empty;
  input wire host_fifo_full;
  input wire host_fifo_overflow;
  output wire host_fifo_pop;
  output wire host_fifo_flush;
  output wire host_fifo_overflow_clear;

  // configuration
  output wire cfg_rx_enable;
  output wire cfg_cir_capture;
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

  // from the transfer, decode and response
  wire host_code_guard;
  wire host_apb_live;
  wire [APB_WORD_ADDR_W-1:0] host_apb_setup_word;
  wire [CODE_INDEX_W-1:0] host_apb_code_index;
  wire host_apb_write;
  wire [APB_DATA_W-1:0] host_apb_wdata;
  wire [APB_STRB_W-1:0] host_apb_strobe;
  wire [APB_DATA_W-1:0] host_apb_mask;
  wire host_apb_access;
  wire host_apb_update;
  wire host_apb_commit_write;
  wire host_apb_commit_read;
  wire [READ_SOURCES-1:0] host_apb_read;
  wire host_apb_code_hit;
  wire host_apb_hit_ctrl;
  wire host_apb_hit_soft_reset;
  wire host_apb_hit_irq_status;
  wire host_apb_hit_irq_enable;
  wire host_apb_hit_fe_cfg;
  wire host_apb_hit_acq_cfg0;
  wire host_apb_hit_acq_cfg1;
  wire host_apb_hit_acq_cfg2;
  wire host_apb_hit_fpd_cfg;
  wire host_apb_hit_ant_delay;
  wire host_apb_hit_tx_cfg;
  wire host_apb_hit_rx_tag;
  wire host_apb_hit_code_commit;
  wire host_apb_hit_time_load_lo;
  wire host_apb_hit_time_load_hi;
  wire host_apb_hit_time_load;
  wire host_apb_hit_time_snap_lo;
  wire host_apb_hit_tx_time_lo;
  wire host_apb_hit_tx_time_hi;
  wire host_apb_hit_tx_req;
  wire host_apb_hit_trk_alpha;
  wire host_apb_hit_trk_beta;
  wire host_apb_hit_trk_dt_limit;
  wire host_apb_hit_pres_time_lo;
  wire host_apb_hit_pres_time_hi;
  wire host_apb_hit_rng_cmd;
  wire host_apb_hit_rng_rx1;
  wire host_apb_hit_rng_tx2;
  wire host_apb_hit_rng_rx3;
  wire host_apb_hit_rng_hi;
  wire host_apb_hit_fifo_status;
  wire host_apb_hit_fifo_data3;

  // from the configuration registers and code words
  wire [APB_DATA_W-1:0] host_val_ctrl;
  wire [APB_DATA_W-1:0] host_val_irq_enable;
  wire [APB_DATA_W-1:0] host_val_fe_cfg;
  wire [APB_DATA_W-1:0] host_val_acq_cfg0;
  wire [APB_DATA_W-1:0] host_val_acq_cfg1;
  wire [APB_DATA_W-1:0] host_val_acq_cfg2;
  wire [APB_DATA_W-1:0] host_val_fpd_cfg;
  wire [APB_DATA_W-1:0] host_val_ant_delay;
  wire [APB_DATA_W-1:0] host_val_tx_cfg;
  wire [APB_DATA_W-1:0] host_val_rx_tag;
  wire [APB_DATA_W-1:0] host_val_time_load_lo;
  wire [APB_DATA_W-1:0] host_val_time_load_hi;
  wire [APB_DATA_W-1:0] host_val_tx_time_hi;
  wire [APB_DATA_W-1:0] host_val_trk_alpha;
  wire [APB_DATA_W-1:0] host_val_trk_beta;
  wire [APB_DATA_W-1:0] host_val_pres_time_hi;
  wire [APB_DATA_W-1:0] host_val_rng_cmd;
  wire [APB_DATA_W-1:0] host_val_rng_hi;
  wire [IRQ_W-1:0] host_reg_irq_enable;
  wire [APB_DATA_W-1:0] host_reg_tx_time_lo;
  wire [APB_DATA_W-1:0] host_reg_pres_time_lo;
  wire [TIME_W-1:0] host_reg_tp;
  wire [RNG_CMD_CTRL_W-1:0] host_reg_rng_ctrl;
  wire [APB_DATA_W-1:0] host_reg_rng_rx1;
  wire [APB_DATA_W-1:0] host_reg_rng_tx2;
  wire [APB_DATA_W-1:0] host_reg_rng_rx3;

  // from the requests, command register, interrupts and FIFO window
  wire [TIME_HI_W-1:0] host_reg_time_snap_hi;
  wire host_cmd_taken;
  wire [IRQ_W-1:0] host_reg_irq_status;

  // transfer, decode and response
  sfu_host_apb_decode #(
      .FFT_N(FFT_N)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .pslverr(pslverr),
      .cfg_rx_enable(cfg_rx_enable),
      .acq_busy(acq_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fpd_busy(fpd_busy),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .host_rdo_active(host_rdo_active),
      .host_code_guard(host_code_guard),
      .host_cmd_taken(host_cmd_taken),
      .host_apb_live(host_apb_live),
      .host_apb_setup_word(host_apb_setup_word),
      .host_apb_code_index(host_apb_code_index),
      .host_apb_write(host_apb_write),
      .host_apb_wdata(host_apb_wdata),
      .host_apb_strobe(host_apb_strobe),
      .host_apb_mask(host_apb_mask),
      .host_apb_access(host_apb_access),
      .host_apb_update(host_apb_update),
      .host_apb_commit_write(host_apb_commit_write),
      .host_apb_commit_read(host_apb_commit_read),
      .host_apb_read(host_apb_read),
      .host_apb_code_hit(host_apb_code_hit),
      .host_apb_hit_ctrl(host_apb_hit_ctrl),
      .host_apb_hit_soft_reset(host_apb_hit_soft_reset),
      .host_apb_hit_irq_status(host_apb_hit_irq_status),
      .host_apb_hit_irq_enable(host_apb_hit_irq_enable),
      .host_apb_hit_fe_cfg(host_apb_hit_fe_cfg),
      .host_apb_hit_acq_cfg0(host_apb_hit_acq_cfg0),
      .host_apb_hit_acq_cfg1(host_apb_hit_acq_cfg1),
      .host_apb_hit_acq_cfg2(host_apb_hit_acq_cfg2),
      .host_apb_hit_fpd_cfg(host_apb_hit_fpd_cfg),
      .host_apb_hit_ant_delay(host_apb_hit_ant_delay),
      .host_apb_hit_tx_cfg(host_apb_hit_tx_cfg),
      .host_apb_hit_rx_tag(host_apb_hit_rx_tag),
      .host_apb_hit_code_commit(host_apb_hit_code_commit),
      .host_apb_hit_time_load_lo(host_apb_hit_time_load_lo),
      .host_apb_hit_time_load_hi(host_apb_hit_time_load_hi),
      .host_apb_hit_time_load(host_apb_hit_time_load),
      .host_apb_hit_time_snap_lo(host_apb_hit_time_snap_lo),
      .host_apb_hit_tx_time_lo(host_apb_hit_tx_time_lo),
      .host_apb_hit_tx_time_hi(host_apb_hit_tx_time_hi),
      .host_apb_hit_tx_req(host_apb_hit_tx_req),
      .host_apb_hit_trk_alpha(host_apb_hit_trk_alpha),
      .host_apb_hit_trk_beta(host_apb_hit_trk_beta),
      .host_apb_hit_trk_dt_limit(host_apb_hit_trk_dt_limit),
      .host_apb_hit_pres_time_lo(host_apb_hit_pres_time_lo),
      .host_apb_hit_pres_time_hi(host_apb_hit_pres_time_hi),
      .host_apb_hit_rng_cmd(host_apb_hit_rng_cmd),
      .host_apb_hit_rng_rx1(host_apb_hit_rng_rx1),
      .host_apb_hit_rng_tx2(host_apb_hit_rng_tx2),
      .host_apb_hit_rng_rx3(host_apb_hit_rng_rx3),
      .host_apb_hit_rng_hi(host_apb_hit_rng_hi),
      .host_apb_hit_fifo_status(host_apb_hit_fifo_status),
      .host_apb_hit_fifo_data3(host_apb_hit_fifo_data3)
  );

  // read path
  sfu_host_apb_read #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_read (
      .host_apb_read(host_apb_read),
      .prdata(prdata),
      .sys_time(sys_time),
      .fe_nco_word(fe_nco_word),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fpd_busy(fpd_busy),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .trk_busy(trk_busy),
      .host_rdo_active(host_rdo_active),
      .host_code_guard(host_code_guard),
      .host_fifo_head(host_fifo_head),
      .host_fifo_level(host_fifo_level),
      .host_fifo_empty(host_fifo_empty),
      .host_fifo_full(host_fifo_full),
      .host_fifo_overflow(host_fifo_overflow),
      .host_reg_irq_status(host_reg_irq_status),
      .host_reg_time_snap_hi(host_reg_time_snap_hi),
      .host_val_ctrl(host_val_ctrl),
      .host_val_irq_enable(host_val_irq_enable),
      .host_val_fe_cfg(host_val_fe_cfg),
      .host_val_acq_cfg0(host_val_acq_cfg0),
      .host_val_acq_cfg1(host_val_acq_cfg1),
      .host_val_acq_cfg2(host_val_acq_cfg2),
      .host_val_fpd_cfg(host_val_fpd_cfg),
      .host_val_ant_delay(host_val_ant_delay),
      .host_val_tx_cfg(host_val_tx_cfg),
      .host_val_rx_tag(host_val_rx_tag),
      .host_val_time_load_lo(host_val_time_load_lo),
      .host_val_time_load_hi(host_val_time_load_hi),
      .host_val_tx_time_hi(host_val_tx_time_hi),
      .host_val_trk_alpha(host_val_trk_alpha),
      .host_val_trk_beta(host_val_trk_beta),
      .host_val_pres_time_hi(host_val_pres_time_hi),
      .host_val_rng_cmd(host_val_rng_cmd),
      .host_val_rng_hi(host_val_rng_hi),
      .host_reg_tx_time_lo(host_reg_tx_time_lo),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .host_reg_pres_time_lo(host_reg_pres_time_lo),
      .host_reg_rng_rx1(host_reg_rng_rx1),
      .host_reg_rng_tx2(host_reg_rng_tx2),
      .host_reg_rng_rx3(host_reg_rng_rx3),
      .host_code(host_code)
  );

  // configuration registers and code words
  sfu_host_apb_cfg #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .host_apb_update(host_apb_update),
      .host_apb_commit_write(host_apb_commit_write),
      .host_apb_code_hit(host_apb_code_hit),
      .host_apb_code_index(host_apb_code_index),
      .host_apb_wdata(host_apb_wdata),
      .host_apb_mask(host_apb_mask),
      .host_apb_hit_ctrl(host_apb_hit_ctrl),
      .host_apb_hit_irq_enable(host_apb_hit_irq_enable),
      .host_apb_hit_fe_cfg(host_apb_hit_fe_cfg),
      .host_apb_hit_acq_cfg0(host_apb_hit_acq_cfg0),
      .host_apb_hit_acq_cfg1(host_apb_hit_acq_cfg1),
      .host_apb_hit_acq_cfg2(host_apb_hit_acq_cfg2),
      .host_apb_hit_fpd_cfg(host_apb_hit_fpd_cfg),
      .host_apb_hit_ant_delay(host_apb_hit_ant_delay),
      .host_apb_hit_tx_cfg(host_apb_hit_tx_cfg),
      .host_apb_hit_rx_tag(host_apb_hit_rx_tag),
      .host_apb_hit_time_load_lo(host_apb_hit_time_load_lo),
      .host_apb_hit_time_load_hi(host_apb_hit_time_load_hi),
      .host_apb_hit_tx_time_lo(host_apb_hit_tx_time_lo),
      .host_apb_hit_tx_time_hi(host_apb_hit_tx_time_hi),
      .host_apb_hit_trk_alpha(host_apb_hit_trk_alpha),
      .host_apb_hit_trk_beta(host_apb_hit_trk_beta),
      .host_apb_hit_trk_dt_limit(host_apb_hit_trk_dt_limit),
      .host_apb_hit_pres_time_lo(host_apb_hit_pres_time_lo),
      .host_apb_hit_pres_time_hi(host_apb_hit_pres_time_hi),
      .host_apb_hit_rng_cmd(host_apb_hit_rng_cmd),
      .host_apb_hit_rng_rx1(host_apb_hit_rng_rx1),
      .host_apb_hit_rng_tx2(host_apb_hit_rng_tx2),
      .host_apb_hit_rng_rx3(host_apb_hit_rng_rx3),
      .host_apb_hit_rng_hi(host_apb_hit_rng_hi),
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
      .host_rx_tag_value(host_rx_tag_value),
      .host_tb_load_value(host_tb_load_value),
      .host_tx_time(host_tx_time),
      .host_val_ctrl(host_val_ctrl),
      .host_val_irq_enable(host_val_irq_enable),
      .host_val_fe_cfg(host_val_fe_cfg),
      .host_val_acq_cfg0(host_val_acq_cfg0),
      .host_val_acq_cfg1(host_val_acq_cfg1),
      .host_val_acq_cfg2(host_val_acq_cfg2),
      .host_val_fpd_cfg(host_val_fpd_cfg),
      .host_val_ant_delay(host_val_ant_delay),
      .host_val_tx_cfg(host_val_tx_cfg),
      .host_val_rx_tag(host_val_rx_tag),
      .host_val_time_load_lo(host_val_time_load_lo),
      .host_val_time_load_hi(host_val_time_load_hi),
      .host_val_tx_time_hi(host_val_tx_time_hi),
      .host_val_trk_alpha(host_val_trk_alpha),
      .host_val_trk_beta(host_val_trk_beta),
      .host_val_pres_time_hi(host_val_pres_time_hi),
      .host_val_rng_cmd(host_val_rng_cmd),
      .host_val_rng_hi(host_val_rng_hi),
      .host_reg_irq_enable(host_reg_irq_enable),
      .host_reg_tx_time_lo(host_reg_tx_time_lo),
      .host_reg_pres_time_lo(host_reg_pres_time_lo),
      .host_reg_tp(host_reg_tp),
      .host_reg_rng_ctrl(host_reg_rng_ctrl),
      .host_reg_rng_rx1(host_reg_rng_rx1),
      .host_reg_rng_tx2(host_reg_rng_tx2),
      .host_reg_rng_rx3(host_reg_rng_rx3)
  );

  // requests, command register, interrupts and FIFO window
  sfu_host_apb_cmd #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .host_apb_setup_word(host_apb_setup_word),
      .host_apb_access(host_apb_access),
      .host_apb_write(host_apb_write),
      .host_apb_live(host_apb_live),
      .host_apb_wdata(host_apb_wdata),
      .host_apb_strobe(host_apb_strobe),
      .host_apb_mask(host_apb_mask),
      .host_apb_update(host_apb_update),
      .host_apb_commit_write(host_apb_commit_write),
      .host_apb_commit_read(host_apb_commit_read),
      .host_apb_hit_soft_reset(host_apb_hit_soft_reset),
      .host_apb_hit_code_commit(host_apb_hit_code_commit),
      .host_apb_hit_time_load(host_apb_hit_time_load),
      .host_apb_hit_rx_tag(host_apb_hit_rx_tag),
      .host_apb_hit_tx_req(host_apb_hit_tx_req),
      .host_apb_hit_time_snap_lo(host_apb_hit_time_snap_lo),
      .host_apb_hit_irq_status(host_apb_hit_irq_status),
      .host_apb_hit_fifo_status(host_apb_hit_fifo_status),
      .host_apb_hit_fifo_data3(host_apb_hit_fifo_data3),
      .sys_time(sys_time),
      .fft_spectrum_busy(fft_spectrum_busy),
      .host_reg_irq_enable(host_reg_irq_enable),
      .host_reg_rng_ctrl(host_reg_rng_ctrl),
      .host_val_rng_cmd(host_val_rng_cmd),
      .host_val_rng_hi(host_val_rng_hi),
      .host_reg_rng_rx1(host_reg_rng_rx1),
      .host_reg_rng_tx2(host_reg_rng_tx2),
      .host_reg_rng_rx3(host_reg_rng_rx3),
      .host_reg_tp(host_reg_tp),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .host_tx_abort(host_tx_abort),
      .host_trk_clear(host_trk_clear),
      .host_tb_load(host_tb_load),
      .host_rx_tag_load(host_rx_tag_load),
      .host_tx_req(host_tx_req),
      .host_tx_symbols(host_tx_symbols),
      .host_tx_tag(host_tx_tag),
      .host_fifo_flush(host_fifo_flush),
      .host_reg_time_snap_hi(host_reg_time_snap_hi),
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
      .host_cmd_taken(host_cmd_taken),
      .host_fifo_accept_rx(host_fifo_accept_rx),
      .host_fifo_accept_tx(host_fifo_accept_tx),
      .host_fifo_accept_trk(host_fifo_accept_trk),
      .host_fifo_accept_error(host_fifo_accept_error),
      .host_fifo_drop(host_fifo_drop),
      .host_rdo_truncated(host_rdo_truncated),
      .irq(irq),
      .host_reg_irq_status(host_reg_irq_status),
      .host_fifo_pop(host_fifo_pop),
      .host_fifo_overflow_clear(host_fifo_overflow_clear)
  );

endmodule
