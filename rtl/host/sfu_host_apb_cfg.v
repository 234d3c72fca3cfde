// Configuration registers and code words of the APB register file.
// A write takes effect at the edge that completes its access. Every register
// merges the strobed bytes of the write data with its own image, the value a
// read of its address returns, so the address decode drives only the write
// enables. The images go to the read path as they are read.

module sfu_host_apb_cfg #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,

    host_apb_update,
    host_apb_commit_write,
    host_apb_code_hit,
    host_apb_code_index,
    host_apb_wdata,
    host_apb_mask,

    host_apb_hit_ctrl,
    host_apb_hit_irq_enable,
    host_apb_hit_fe_cfg,
    host_apb_hit_acq_cfg0,
    host_apb_hit_acq_cfg1,
    host_apb_hit_acq_cfg2,
    host_apb_hit_fpd_cfg,
    host_apb_hit_ant_delay,
    host_apb_hit_tx_cfg,
    host_apb_hit_rx_tag,
    host_apb_hit_time_load_lo,
    host_apb_hit_time_load_hi,
    host_apb_hit_tx_time_lo,
    host_apb_hit_tx_time_hi,
    host_apb_hit_trk_alpha,
    host_apb_hit_trk_beta,
    host_apb_hit_trk_dt_limit,
    host_apb_hit_pres_time_lo,
    host_apb_hit_pres_time_hi,
    host_apb_hit_rng_cmd,
    host_apb_hit_rng_rx1,
    host_apb_hit_rng_tx2,
    host_apb_hit_rng_rx3,
    host_apb_hit_rng_hi,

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
    host_rx_tag_value,
    host_tb_load_value,
    host_tx_time,

    host_val_ctrl,
    host_val_irq_enable,
    host_val_fe_cfg,
    host_val_acq_cfg0,
    host_val_acq_cfg1,
    host_val_acq_cfg2,
    host_val_fpd_cfg,
    host_val_ant_delay,
    host_val_tx_cfg,
    host_val_rx_tag,
    host_val_time_load_lo,
    host_val_time_load_hi,
    host_val_tx_time_hi,
    host_val_trk_alpha,
    host_val_trk_beta,
    host_val_pres_time_hi,
    host_val_rng_cmd,
    host_val_rng_hi,
    host_reg_irq_enable,
    host_reg_tx_time_lo,
    host_reg_pres_time_lo,
    host_reg_tp,
    host_reg_rng_ctrl,
    host_reg_rng_rx1,
    host_reg_rng_tx2,
    host_reg_rng_rx3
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

  // access phase and decode
  input wire host_apb_update;
  input wire host_apb_commit_write;
  input wire host_apb_code_hit;
  input wire [CODE_INDEX_W-1:0] host_apb_code_index;
  input wire [APB_DATA_W-1:0] host_apb_wdata;
  input wire [APB_DATA_W-1:0] host_apb_mask;
  input wire host_apb_hit_ctrl;
  input wire host_apb_hit_irq_enable;
  input wire host_apb_hit_fe_cfg;
  input wire host_apb_hit_acq_cfg0;
  input wire host_apb_hit_acq_cfg1;
  input wire host_apb_hit_acq_cfg2;
  input wire host_apb_hit_fpd_cfg;
  input wire host_apb_hit_ant_delay;
  input wire host_apb_hit_tx_cfg;
  input wire host_apb_hit_rx_tag;
  input wire host_apb_hit_time_load_lo;
  input wire host_apb_hit_time_load_hi;
  input wire host_apb_hit_tx_time_lo;
  input wire host_apb_hit_tx_time_hi;
  input wire host_apb_hit_trk_alpha;
  input wire host_apb_hit_trk_beta;
  input wire host_apb_hit_trk_dt_limit;
  input wire host_apb_hit_pres_time_lo;
  input wire host_apb_hit_pres_time_hi;
  input wire host_apb_hit_rng_cmd;
  input wire host_apb_hit_rng_rx1;
  input wire host_apb_hit_rng_tx2;
  input wire host_apb_hit_rng_rx3;
  input wire host_apb_hit_rng_hi;

  // configuration
  output wire cfg_rx_enable;
  output wire cfg_cir_capture;
  output reg [DC_SHIFT_W-1:0] cfg_dc_shift;
  output reg [GAIN_W-1:0] cfg_gain;
  output reg [FACTOR_W-1:0] cfg_det_factor;
  output reg [ACQ_CFG0_DET_SYMBOLS_W-1:0] cfg_det_symbols;
  output reg [ACQ_CFG0_CFO_SYMBOLS_W-1:0] cfg_cfo_symbols;
  output reg [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output reg [SYM_COUNT_W-1:0] cfg_acc_symbols;
  output reg [SYM_COUNT_W-1:0] cfg_min_acc;
  output reg [FACTOR_W-1:0] cfg_marker_frac;
  output reg [INDEX_W-1:0] cfg_guard;
  output reg [FACTOR_W-1:0] cfg_noise_factor;
  output reg [FACTOR_W-1:0] cfg_peak_frac;
  output reg [INDEX_W-1:0] cfg_search_back;
  output reg [ANT_DELAY_W-1:0] cfg_ant_delay_rx;
  output reg [ANT_DELAY_W-1:0] cfg_ant_delay_tx;
  output reg [TURNAROUND_W-1:0] cfg_turnaround;
  output reg [TRK_GAIN_W-1:0] cfg_trk_alpha;
  output reg [TRK_GAIN_W-1:0] cfg_trk_beta;
  output reg [DT_LIMIT_W-1:0] cfg_trk_dt_limit;

  // code and the values held with the requests
  output reg [CODE_W-1:0] host_code;
  output wire [TAG_W-1:0] host_rx_tag_value;
  output wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  output wire [TIME_W-1:0] host_tx_time;

  // register images as read, and stored words that the read path, the
  // command register and the interrupts take as they are
  output wire [APB_DATA_W-1:0] host_val_ctrl;
  output wire [APB_DATA_W-1:0] host_val_irq_enable;
  output wire [APB_DATA_W-1:0] host_val_fe_cfg;
  output wire [APB_DATA_W-1:0] host_val_acq_cfg0;
  output wire [APB_DATA_W-1:0] host_val_acq_cfg1;
  output wire [APB_DATA_W-1:0] host_val_acq_cfg2;
  output wire [APB_DATA_W-1:0] host_val_fpd_cfg;
  output wire [APB_DATA_W-1:0] host_val_ant_delay;
  output wire [APB_DATA_W-1:0] host_val_tx_cfg;
  output wire [APB_DATA_W-1:0] host_val_rx_tag;
  output wire [APB_DATA_W-1:0] host_val_time_load_lo;
  output wire [APB_DATA_W-1:0] host_val_time_load_hi;
  output wire [APB_DATA_W-1:0] host_val_tx_time_hi;
  output wire [APB_DATA_W-1:0] host_val_trk_alpha;
  output wire [APB_DATA_W-1:0] host_val_trk_beta;
  output wire [APB_DATA_W-1:0] host_val_pres_time_hi;
  output wire [APB_DATA_W-1:0] host_val_rng_cmd;
  output wire [APB_DATA_W-1:0] host_val_rng_hi;
  output reg [IRQ_W-1:0] host_reg_irq_enable;
  output reg [APB_DATA_W-1:0] host_reg_tx_time_lo;
  output reg [APB_DATA_W-1:0] host_reg_pres_time_lo;
  output reg [TIME_W-1:0] host_reg_tp;
  output reg [RNG_CMD_CTRL_W-1:0] host_reg_rng_ctrl;
  output reg [APB_DATA_W-1:0] host_reg_rng_rx1;
  output reg [APB_DATA_W-1:0] host_reg_rng_tx2;
  output reg [APB_DATA_W-1:0] host_reg_rng_rx3;

  localparam integer EIGHTH_N_VALUE = FFT_N / 8;
  localparam [INDEX_W-1:0] EIGHTH_N = EIGHTH_N_VALUE[INDEX_W-1:0];

  // stored fields without an output of their own
  reg [CTRL_W-1:0] host_reg_ctrl;
  reg [RX_TAG_TAG_W-1:0] host_reg_rx_tag;
  reg [TIME_LOAD_LO_W-1:0] host_reg_time_load_lo;
  reg [TIME_HI_W-1:0] host_reg_time_load_hi;
  reg [TIME_HI_W-1:0] host_reg_tx_time_hi;
  reg [TIME_HI_W-1:0] host_reg_pres_time_hi;
  reg [3*TAG_W-1:0] host_reg_rng_tags;
  reg [RNG_HI_W-1:0] host_reg_rng_hi;

  // The front end spreads cfg_dc_shift and cfg_gain over a large fan-out, so
  // reads take a copy of their own to stay off that buffer tree.
  reg [DC_SHIFT_W-1:0] host_reg_dc_shift_copy;
  reg [GAIN_W-1:0] host_reg_gain_copy;

  // write data merged into the addressed register
  // each register takes only its own fields of its merge
  /* verilator lint_off UNUSEDSIGNAL */
  wire [APB_DATA_W-1:0] host_merged_ctrl;
  wire [APB_DATA_W-1:0] host_merged_irq_enable;
  wire [APB_DATA_W-1:0] host_merged_fe_cfg;
  wire [APB_DATA_W-1:0] host_merged_acq_cfg0;
  wire [APB_DATA_W-1:0] host_merged_acq_cfg1;
  wire [APB_DATA_W-1:0] host_merged_acq_cfg2;
  wire [APB_DATA_W-1:0] host_merged_fpd_cfg;
  wire [APB_DATA_W-1:0] host_merged_ant_delay;
  wire [APB_DATA_W-1:0] host_merged_tx_cfg;
  wire [APB_DATA_W-1:0] host_merged_rx_tag;
  wire [APB_DATA_W-1:0] host_merged_time_load_lo;
  wire [APB_DATA_W-1:0] host_merged_time_load_hi;
  wire [APB_DATA_W-1:0] host_merged_tx_time_lo;
  wire [APB_DATA_W-1:0] host_merged_tx_time_hi;
  wire [APB_DATA_W-1:0] host_merged_trk_alpha;
  wire [APB_DATA_W-1:0] host_merged_trk_beta;
  wire [APB_DATA_W-1:0] host_merged_trk_dt_limit;
  wire [APB_DATA_W-1:0] host_merged_pres_time_lo;
  wire [APB_DATA_W-1:0] host_merged_pres_time_hi;
  wire [APB_DATA_W-1:0] host_merged_rng_cmd;
  wire [APB_DATA_W-1:0] host_merged_rng_rx1;
  wire [APB_DATA_W-1:0] host_merged_rng_tx2;
  wire [APB_DATA_W-1:0] host_merged_rng_rx3;
  wire [APB_DATA_W-1:0] host_merged_rng_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar word;

  // register images
  assign host_val_ctrl = {30'd0, host_reg_ctrl};
  assign host_val_irq_enable = {{(32 - IRQ_W) {1'b0}}, host_reg_irq_enable};
  assign host_val_fe_cfg = {16'd0, host_reg_gain_copy, 4'd0, host_reg_dc_shift_copy};
  assign host_val_acq_cfg0 = {cfg_drift_ratio, cfg_cfo_symbols, cfg_det_symbols, cfg_det_factor};
  assign host_val_acq_cfg1 = {5'd0, cfg_min_acc, 5'd0, cfg_acc_symbols};
  assign host_val_acq_cfg2 = {{(16 - INDEX_W) {1'b0}}, cfg_guard, 8'd0, cfg_marker_frac};
  assign host_val_fpd_cfg = {
    {(16 - INDEX_W) {1'b0}}, cfg_search_back, cfg_peak_frac, cfg_noise_factor
  };
  assign host_val_ant_delay = {cfg_ant_delay_tx, cfg_ant_delay_rx};
  assign host_val_tx_cfg = {16'd0, cfg_turnaround};
  assign host_val_rx_tag = {24'd0, host_reg_rx_tag};
  assign host_val_time_load_lo = {host_reg_time_load_lo, 7'd0};
  assign host_val_time_load_hi = {24'd0, host_reg_time_load_hi};
  assign host_val_tx_time_hi = {24'd0, host_reg_tx_time_hi};
  assign host_val_trk_alpha = {16'd0, cfg_trk_alpha};
  assign host_val_trk_beta = {16'd0, cfg_trk_beta};
  assign host_val_pres_time_hi = {24'd0, host_reg_pres_time_hi};
  assign host_val_rng_cmd = {host_reg_rng_tags, 5'd0, host_reg_rng_ctrl};
  assign host_val_rng_hi = {8'd0, host_reg_rng_hi};

  // byte-strobe merges
  // Every register merges the strobed bytes with its own image, which is
  // what the read mux returns at its address. Taking the read mux would put
  // the whole address decode in front of the registers.
  assign host_merged_ctrl = (host_val_ctrl & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_irq_enable = (host_val_irq_enable & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_fe_cfg = (host_val_fe_cfg & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_acq_cfg0 = (host_val_acq_cfg0 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_acq_cfg1 = (host_val_acq_cfg1 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_acq_cfg2 = (host_val_acq_cfg2 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_fpd_cfg = (host_val_fpd_cfg & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_ant_delay = (host_val_ant_delay & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_tx_cfg = (host_val_tx_cfg & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rx_tag = (host_val_rx_tag & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_time_load_lo = (host_val_time_load_lo & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_time_load_hi = (host_val_time_load_hi & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_tx_time_lo = (host_reg_tx_time_lo & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_tx_time_hi = (host_val_tx_time_hi & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_trk_alpha = (host_val_trk_alpha & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_trk_beta = (host_val_trk_beta & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_trk_dt_limit = (cfg_trk_dt_limit & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_pres_time_lo = (host_reg_pres_time_lo & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_pres_time_hi = (host_val_pres_time_hi & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rng_cmd = (host_val_rng_cmd & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rng_rx1 = (host_reg_rng_rx1 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rng_tx2 = (host_reg_rng_tx2 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rng_rx3 = (host_reg_rng_rx3 & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);
  assign host_merged_rng_hi = (host_val_rng_hi & ~host_apb_mask) | (host_apb_wdata & host_apb_mask);

  // read/write configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reg_ctrl <= {CTRL_W{1'b0}};
      host_reg_irq_enable <= {IRQ_W{1'b0}};
      cfg_dc_shift <= FE_DC_SHIFT_RESET;
      cfg_gain <= FE_GAIN_RESET;
      host_reg_dc_shift_copy <= FE_DC_SHIFT_RESET;
      host_reg_gain_copy <= FE_GAIN_RESET;
      cfg_det_factor <= DET_FACTOR_RESET;
      cfg_det_symbols <= DET_SYMBOLS_RESET;
      cfg_cfo_symbols <= CFO_SYMBOLS_RESET;
      cfg_drift_ratio <= DRIFT_RATIO_RESET;
      cfg_acc_symbols <= ACC_SYMBOLS_RESET;
      cfg_min_acc <= MIN_ACC_RESET;
      cfg_marker_frac <= MARKER_FRAC_RESET;
      cfg_guard <= EIGHTH_N;
      cfg_noise_factor <= NOISE_FACTOR_RESET;
      cfg_peak_frac <= PEAK_FRAC_RESET;
      cfg_search_back <= EIGHTH_N;
      cfg_ant_delay_rx <= {ANT_DELAY_W{1'b0}};
      cfg_ant_delay_tx <= {ANT_DELAY_W{1'b0}};
      cfg_turnaround <= TURNAROUND_RESET;
      host_reg_rx_tag <= {RX_TAG_TAG_W{1'b0}};
      host_reg_time_load_lo <= {TIME_LOAD_LO_W{1'b0}};
      host_reg_time_load_hi <= {TIME_HI_W{1'b0}};
      host_reg_tx_time_lo <= {APB_DATA_W{1'b0}};
      host_reg_tx_time_hi <= {TIME_HI_W{1'b0}};
      cfg_trk_alpha <= TRK_ALPHA_RESET;
      cfg_trk_beta <= TRK_BETA_RESET;
      cfg_trk_dt_limit <= DT_LIMIT_RESET;
      host_reg_pres_time_lo <= {APB_DATA_W{1'b0}};
      host_reg_pres_time_hi <= {TIME_HI_W{1'b0}};
      host_reg_tp <= {TIME_W{1'b0}};
      host_reg_rng_ctrl <= {RNG_CMD_CTRL_W{1'b0}};
      host_reg_rng_tags <= {(3 * TAG_W) {1'b0}};
      host_reg_rng_rx1 <= {APB_DATA_W{1'b0}};
      host_reg_rng_tx2 <= {APB_DATA_W{1'b0}};
      host_reg_rng_rx3 <= {APB_DATA_W{1'b0}};
      host_reg_rng_hi <= {RNG_HI_W{1'b0}};
    end else if (host_apb_update) begin
      if (host_apb_hit_ctrl) begin
        host_reg_ctrl <= host_merged_ctrl[CTRL_W-1:0];
      end
      if (host_apb_hit_irq_enable) begin
        host_reg_irq_enable <= host_merged_irq_enable[IRQ_W-1:0];
      end
      if (host_apb_hit_fe_cfg) begin
        cfg_dc_shift <= host_merged_fe_cfg[FE_CFG_DC_SHIFT_LSB+:FE_CFG_DC_SHIFT_W];
        cfg_gain <= host_merged_fe_cfg[FE_CFG_GAIN_LSB+:FE_CFG_GAIN_W];
        host_reg_dc_shift_copy <= host_merged_fe_cfg[FE_CFG_DC_SHIFT_LSB+:FE_CFG_DC_SHIFT_W];
        host_reg_gain_copy <= host_merged_fe_cfg[FE_CFG_GAIN_LSB+:FE_CFG_GAIN_W];
      end
      if (host_apb_hit_acq_cfg0) begin
        cfg_det_factor  <= host_merged_acq_cfg0[ACQ_CFG0_DET_FACTOR_LSB+:ACQ_CFG0_DET_FACTOR_W];
        cfg_det_symbols <= host_merged_acq_cfg0[ACQ_CFG0_DET_SYMBOLS_LSB+:ACQ_CFG0_DET_SYMBOLS_W];
        cfg_cfo_symbols <= host_merged_acq_cfg0[ACQ_CFG0_CFO_SYMBOLS_LSB+:ACQ_CFG0_CFO_SYMBOLS_W];
        cfg_drift_ratio <= host_merged_acq_cfg0[ACQ_CFG0_DRIFT_RATIO_LSB+:ACQ_CFG0_DRIFT_RATIO_W];
      end
      if (host_apb_hit_acq_cfg1) begin
        cfg_acc_symbols <= host_merged_acq_cfg1[ACQ_CFG1_ACC_SYMBOLS_LSB+:ACQ_CFG1_ACC_SYMBOLS_W];
        cfg_min_acc <= host_merged_acq_cfg1[ACQ_CFG1_MIN_ACC_LSB+:ACQ_CFG1_MIN_ACC_W];
      end
      if (host_apb_hit_acq_cfg2) begin
        cfg_marker_frac <= host_merged_acq_cfg2[ACQ_CFG2_MARKER_FRAC_LSB+:ACQ_CFG2_MARKER_FRAC_W];
        cfg_guard <= host_merged_acq_cfg2[ACQ_CFG2_GUARD_LSB+:INDEX_W];
      end
      if (host_apb_hit_fpd_cfg) begin
        cfg_noise_factor <= host_merged_fpd_cfg[FPD_CFG_NOISE_FACTOR_LSB+:FPD_CFG_NOISE_FACTOR_W];
        cfg_peak_frac <= host_merged_fpd_cfg[FPD_CFG_PEAK_FRAC_LSB+:FPD_CFG_PEAK_FRAC_W];
        cfg_search_back <= host_merged_fpd_cfg[FPD_CFG_SEARCH_BACK_LSB+:INDEX_W];
      end
      if (host_apb_hit_ant_delay) begin
        cfg_ant_delay_rx <= host_merged_ant_delay[ANT_DELAY_RX_LSB+:ANT_DELAY_RX_W];
        cfg_ant_delay_tx <= host_merged_ant_delay[ANT_DELAY_TX_LSB+:ANT_DELAY_TX_W];
      end
      if (host_apb_hit_tx_cfg) begin
        cfg_turnaround <= host_merged_tx_cfg[TX_CFG_TURNAROUND_LSB+:TX_CFG_TURNAROUND_W];
      end
      if (host_apb_hit_rx_tag) begin
        host_reg_rx_tag <= host_merged_rx_tag[RX_TAG_TAG_LSB+:RX_TAG_TAG_W];
      end
      if (host_apb_hit_time_load_lo) begin
        host_reg_time_load_lo <= host_merged_time_load_lo[TIME_LOAD_LO_LSB+:TIME_LOAD_LO_W];
      end
      if (host_apb_hit_time_load_hi) begin
        host_reg_time_load_hi <= host_merged_time_load_hi[TIME_HI_LSB+:TIME_HI_W];
      end
      if (host_apb_hit_tx_time_lo) begin
        host_reg_tx_time_lo <= host_merged_tx_time_lo;
      end
      if (host_apb_hit_tx_time_hi) begin
        host_reg_tx_time_hi <= host_merged_tx_time_hi[TIME_HI_LSB+:TIME_HI_W];
      end
      if (host_apb_hit_trk_alpha) begin
        cfg_trk_alpha <= host_merged_trk_alpha[TRK_ALPHA_LSB+:TRK_ALPHA_W];
      end
      if (host_apb_hit_trk_beta) begin
        cfg_trk_beta <= host_merged_trk_beta[TRK_BETA_LSB+:TRK_BETA_W];
      end
      if (host_apb_hit_trk_dt_limit) begin
        cfg_trk_dt_limit <= host_merged_trk_dt_limit;
      end
      if (host_apb_hit_pres_time_lo) begin
        host_reg_pres_time_lo <= host_merged_pres_time_lo;
      end
      if (host_apb_hit_pres_time_hi) begin
        host_reg_pres_time_hi <= host_merged_pres_time_hi[TIME_HI_LSB+:TIME_HI_W];
        host_reg_tp <= {host_merged_pres_time_hi[TIME_HI_LSB+:TIME_HI_W], host_reg_pres_time_lo};
      end
      if (host_apb_hit_rng_cmd) begin
        host_reg_rng_ctrl <= host_merged_rng_cmd[RNG_CMD_CTRL_LSB+:RNG_CMD_CTRL_W];
        host_reg_rng_tags <= host_merged_rng_cmd[RNG_CMD_POLL_TAG_LSB+:3*TAG_W];
      end
      if (host_apb_hit_rng_rx1) begin
        host_reg_rng_rx1 <= host_merged_rng_rx1;
      end
      if (host_apb_hit_rng_tx2) begin
        host_reg_rng_tx2 <= host_merged_rng_tx2;
      end
      if (host_apb_hit_rng_rx3) begin
        host_reg_rng_rx3 <= host_merged_rng_rx3;
      end
      if (host_apb_hit_rng_hi) begin
        host_reg_rng_hi <= host_merged_rng_hi[RNG_HI_W-1:0];
      end
    end
  end

  assign cfg_rx_enable = host_reg_ctrl[CTRL_RX_ENABLE_BIT];
  assign cfg_cir_capture = host_reg_ctrl[CTRL_CIR_CAPTURE_BIT];
  assign host_rx_tag_value = host_reg_rx_tag;
  assign host_tb_load_value = {host_reg_time_load_hi, host_reg_time_load_lo};
  assign host_tx_time = {host_reg_tx_time_hi, host_reg_tx_time_lo};

  // code words, reset so that no chip is unknown
  // A word merges the strobed bytes with its own value, which is what the
  // read mux returns at its address. Taking the read mux would put the whole
  // address decode in front of the code registers.
  generate
    for (word = 0; word < CODE_WORDS; word = word + 1) begin : g_code
      wire [APB_DATA_W-1:0] host_code_merged = (host_code[word*APB_DATA_W+:APB_DATA_W] & ~host_apb_mask) |
          (host_apb_wdata & host_apb_mask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_code[word*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
        end else if (host_apb_commit_write && host_apb_code_hit &&
                     (host_apb_code_index == word)) begin
          host_code[word*APB_DATA_W+:APB_DATA_W] <= host_code_merged;
        end
      end
    end
  endgenerate

endmodule
