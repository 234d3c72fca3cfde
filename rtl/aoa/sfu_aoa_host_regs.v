// Configuration, table, code and interrupt registers of the angle-of-arrival
// host interface. Writes come from the APB module as an update strobe with
// the word select and merge the strobed bytes into each register's own value.
// Requests to the other units are registered pulses in the cycle after the
// write, and TAG and OFFSET also change on a push and at the end of a
// calibration.

module sfu_aoa_host_regs #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
) (
    clk,
    rst_n,

    aoa_host_select,
    aoa_host_wdata,
    aoa_host_wmask,
    aoa_host_update,
    aoa_host_code_update,
    aoa_host_read_done,
    aoa_host_code_guard,
    aoa_host_regs_rdata,

    sys_time,
    aoa_acq_state,
    aoa_acq_busy,
    aoa_result_push,
    aoa_host_fifo_accept,
    aoa_host_fifo_accept_error,
    aoa_host_fifo_drop,
    aoa_cal_state,
    aoa_cal_count,
    aoa_cal_done,
    aoa_cal_offset,
    irq,

    cfg_rx_enable,
    cfg_dc_shift,
    cfg_det_factor,
    cfg_det_symbols,
    cfg_cfo_symbols,
    cfg_drift_ratio,
    cfg_marker_frac,
    cfg_min_symbols,
    cfg_noise_factor,
    cfg_peak_frac,
    cfg_span_lo,
    cfg_span_hi,
    cfg_offset,
    cfg_table,
    cfg_cal_expect,
    cfg_cal_frames,

    host_tag,
    host_code,
    host_rx_reset,
    host_fifo_flush,
    host_cal_start,
    host_cal_abort,
    host_tb_load,
    host_tb_load_value
);

  // sfu_derived.vh also sizes the baseband's accumulator, so we take log2 N
  // here and leave that include out
  localparam LOG2N = $clog2(FFT_N);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_regs.vh"
  `include "sfu_aoa_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // access from the APB module
  input wire [AOA_SELECTS-1:0] aoa_host_select;
  input wire [AOA_APB_DATA_W-1:0] aoa_host_wdata;
  input wire [AOA_APB_DATA_W-1:0] aoa_host_wmask;
  input wire aoa_host_update;
  input wire aoa_host_code_update;
  input wire aoa_host_read_done;
  input wire aoa_host_code_guard;
  output reg [AOA_APB_DATA_W-1:0] aoa_host_regs_rdata;

  // status and events
  input wire [TIME_W-1:0] sys_time;
  input wire [ACQ_STATE_W-1:0] aoa_acq_state;
  input wire aoa_acq_busy;
  input wire aoa_result_push;
  input wire aoa_host_fifo_accept;
  input wire aoa_host_fifo_accept_error;
  input wire aoa_host_fifo_drop;
  input wire [AOA_CAL_STATUS_STATE_W-1:0] aoa_cal_state;
  input wire [AOA_CAL_COUNT_W-1:0] aoa_cal_count;
  input wire aoa_cal_done;
  input wire [AOA_PHASE_W-1:0] aoa_cal_offset;
  output wire irq;

  // configuration
  output reg cfg_rx_enable;
  output reg [DC_SHIFT_W-1:0] cfg_dc_shift;
  output reg [FACTOR_W-1:0] cfg_det_factor;
  output reg [AOA_ACQ_CFG0_DET_SYMBOLS_W-1:0] cfg_det_symbols;
  output reg [AOA_ACQ_CFG0_CFO_SYMBOLS_W-1:0] cfg_cfo_symbols;
  output reg [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output reg [FACTOR_W-1:0] cfg_marker_frac;
  output reg [SYM_COUNT_W-1:0] cfg_min_symbols;
  output reg [FACTOR_W-1:0] cfg_noise_factor;
  output reg [FACTOR_W-1:0] cfg_peak_frac;
  output reg [AOA_PHASE_W-1:0] cfg_span_lo;
  output reg [AOA_PHASE_W-1:0] cfg_span_hi;
  output reg [AOA_PHASE_W-1:0] cfg_offset;
  output reg [AOA_TABLE_W-1:0] cfg_table;
  output reg [AOA_PHASE_W-1:0] cfg_cal_expect;
  output reg [AOA_CAL_FRAMES_W-1:0] cfg_cal_frames;

  // code, tag and requests
  output reg [TAG_W-1:0] host_tag;
  output reg [AOA_CODE_W-1:0] host_code;
  output reg host_rx_reset;
  output reg host_fifo_flush;
  output reg host_cal_start;
  output reg host_cal_abort;
  output reg host_tb_load;
  output wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  localparam integer LOG2N_VALUE = LOG2N;
  localparam integer WINDOW_VALUE = WINDOW;
  localparam integer FIFO_DEPTH_VALUE = FIFO_DEPTH;
  localparam integer MULTIPLIERS_VALUE = AOA_MULTIPLIERS;
  localparam [AOA_CONFIG_INFO_LOG2N_W-1:0] INFO_LOG2N = LOG2N_VALUE[AOA_CONFIG_INFO_LOG2N_W-1:0];
  localparam [AOA_CONFIG_INFO_WINDOW_W-1:0] INFO_WINDOW =
      WINDOW_VALUE[AOA_CONFIG_INFO_WINDOW_W-1:0];
  localparam [AOA_CONFIG_INFO_FIFO_DEPTH_W-1:0] INFO_FIFO_DEPTH =
      FIFO_DEPTH_VALUE[AOA_CONFIG_INFO_FIFO_DEPTH_W-1:0];
  localparam [AOA_CONFIG_INFO_MULTIPLIERS_W-1:0] INFO_MULTIPLIERS =
      MULTIPLIERS_VALUE[AOA_CONFIG_INFO_MULTIPLIERS_W-1:0];

  // stored fields without an output of their own
  reg [AOA_IRQ_W-1:0] aoa_host_irq_status;
  reg [AOA_IRQ_W-1:0] aoa_host_irq_enable;
  reg [AOA_TIME_LOAD_LO_W-1:0] aoa_host_time_load_lo;
  reg [AOA_TIME_HI_W-1:0] aoa_host_time_load_hi;
  reg [AOA_TIME_HI_W-1:0] aoa_host_time_snap_hi;

  // register images as read
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_config_info;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_ctrl;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_status;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_irq_status;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_irq_enable;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_fe_cfg;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_acq_cfg0;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_acq_cfg1;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_angle_cfg;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_span;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_offset;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_tag;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_cal_cfg;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_cal_status;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_time_load_lo;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_time_load_hi;
  reg [AOA_APB_DATA_W-1:0] aoa_host_image_time_snap_hi;
  wire [AOA_SELECTS*AOA_APB_DATA_W-1:0] aoa_host_image;

  // write data merged into the addressed register
  // each register takes only its own fields of its merge
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_ctrl;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_irq_enable;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_fe_cfg;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_acq_cfg0;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_acq_cfg1;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_angle_cfg;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_span;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_offset;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_cal_cfg;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_time_load_lo;
  wire [AOA_APB_DATA_W-1:0] aoa_host_merged_time_load_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AOA_ACQ_CFG0_DET_SYMBOLS_W-1:0] aoa_host_det_symbols_written;
  wire [AOA_ACQ_CFG0_CFO_SYMBOLS_W-1:0] aoa_host_cfo_symbols_written;
  wire [SYM_COUNT_W-1:0] aoa_host_min_symbols_written;

  wire aoa_host_tag_load;
  wire [AOA_IRQ_W-1:0] aoa_host_irq_set;
  wire [AOA_IRQ_W-1:0] aoa_host_irq_clear;
  wire aoa_host_soft_reset;
  wire aoa_host_cal_ctrl;

  genvar word;

  // register images
  always @(*) begin
    aoa_host_image_config_info = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_config_info[AOA_CONFIG_INFO_LOG2N_LSB+:AOA_CONFIG_INFO_LOG2N_W] = INFO_LOG2N;
    aoa_host_image_config_info[AOA_CONFIG_INFO_WINDOW_LSB+:AOA_CONFIG_INFO_WINDOW_W] = INFO_WINDOW;
    aoa_host_image_config_info[AOA_CONFIG_INFO_FIFO_DEPTH_LSB+:AOA_CONFIG_INFO_FIFO_DEPTH_W] =
        INFO_FIFO_DEPTH;
    aoa_host_image_config_info[AOA_CONFIG_INFO_MULTIPLIERS_LSB+:AOA_CONFIG_INFO_MULTIPLIERS_W] =
        INFO_MULTIPLIERS;

    aoa_host_image_ctrl = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_ctrl[AOA_CTRL_RX_ENABLE_BIT] = cfg_rx_enable;

    aoa_host_image_status = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_status[AOA_STATUS_RX_STATE_LSB+:AOA_STATUS_RX_STATE_W] = aoa_acq_state;
    aoa_host_image_status[AOA_STATUS_IN_FLIGHT_BIT] = aoa_acq_busy;
    aoa_host_image_status[AOA_STATUS_CODE_GUARD_BIT] = aoa_host_code_guard;
    aoa_host_image_status[AOA_STATUS_CAL_STATE_LSB+:AOA_STATUS_CAL_STATE_W] = aoa_cal_state;

    aoa_host_image_irq_status = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_irq_status[AOA_IRQ_W-1:0] = aoa_host_irq_status;
    aoa_host_image_irq_enable = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_irq_enable[AOA_IRQ_W-1:0] = aoa_host_irq_enable;

    aoa_host_image_fe_cfg = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_fe_cfg[AOA_FE_CFG_DC_SHIFT_LSB+:AOA_FE_CFG_DC_SHIFT_W] = cfg_dc_shift;

    aoa_host_image_acq_cfg0 = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_acq_cfg0[AOA_ACQ_CFG0_DET_FACTOR_LSB+:AOA_ACQ_CFG0_DET_FACTOR_W] =
        cfg_det_factor;
    aoa_host_image_acq_cfg0[AOA_ACQ_CFG0_DET_SYMBOLS_LSB+:AOA_ACQ_CFG0_DET_SYMBOLS_W] =
        cfg_det_symbols;
    aoa_host_image_acq_cfg0[AOA_ACQ_CFG0_CFO_SYMBOLS_LSB+:AOA_ACQ_CFG0_CFO_SYMBOLS_W] =
        cfg_cfo_symbols;
    aoa_host_image_acq_cfg0[AOA_ACQ_CFG0_DRIFT_RATIO_LSB+:AOA_ACQ_CFG0_DRIFT_RATIO_W] =
        cfg_drift_ratio;

    aoa_host_image_acq_cfg1 = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_acq_cfg1[AOA_ACQ_CFG1_MARKER_FRAC_LSB+:AOA_ACQ_CFG1_MARKER_FRAC_W] =
        cfg_marker_frac;
    aoa_host_image_acq_cfg1[AOA_ACQ_CFG1_MIN_SYMBOLS_LSB+:AOA_ACQ_CFG1_MIN_SYMBOLS_W] =
        cfg_min_symbols;

    aoa_host_image_angle_cfg = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_angle_cfg[AOA_ANGLE_CFG_NOISE_FACTOR_LSB+:AOA_ANGLE_CFG_NOISE_FACTOR_W] =
        cfg_noise_factor;
    aoa_host_image_angle_cfg[AOA_ANGLE_CFG_PEAK_FRAC_LSB+:AOA_ANGLE_CFG_PEAK_FRAC_W] =
        cfg_peak_frac;

    aoa_host_image_span = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_span[AOA_SPAN_LO_LSB+:AOA_SPAN_LO_W] = cfg_span_lo;
    aoa_host_image_span[AOA_SPAN_HI_LSB+:AOA_SPAN_HI_W] = cfg_span_hi;

    aoa_host_image_offset = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_offset[AOA_OFFSET_PHASE_LSB+:AOA_OFFSET_PHASE_W] = cfg_offset;

    aoa_host_image_tag = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_tag[AOA_TAG_VALUE_LSB+:AOA_TAG_VALUE_W] = host_tag;

    aoa_host_image_cal_cfg = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_cal_cfg[AOA_CAL_CFG_EXPECT_LSB+:AOA_CAL_CFG_EXPECT_W] = cfg_cal_expect;
    aoa_host_image_cal_cfg[AOA_CAL_CFG_FRAMES_LSB+:AOA_CAL_CFG_FRAMES_W] = cfg_cal_frames;

    aoa_host_image_cal_status = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_cal_status[AOA_CAL_STATUS_STATE_LSB+:AOA_CAL_STATUS_STATE_W] = aoa_cal_state;
    aoa_host_image_cal_status[AOA_CAL_STATUS_COUNT_LSB+:AOA_CAL_STATUS_COUNT_W] = aoa_cal_count;

    aoa_host_image_time_load_lo = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_time_load_lo[AOA_TIME_LOAD_LO_LSB+:AOA_TIME_LOAD_LO_W] = aoa_host_time_load_lo;
    aoa_host_image_time_load_hi = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_time_load_hi[AOA_TIME_HI_LSB+:AOA_TIME_HI_W] = aoa_host_time_load_hi;
    aoa_host_image_time_snap_hi = {AOA_APB_DATA_W{1'b0}};
    aoa_host_image_time_snap_hi[AOA_TIME_HI_LSB+:AOA_TIME_HI_W] = aoa_host_time_snap_hi;
  end

  // images by select bit, write-only words and the FIFO window read zero here
  assign aoa_host_image[AOA_SEL_ID*AOA_APB_DATA_W+:AOA_APB_DATA_W] = AOA_ID_VALUE;
  assign aoa_host_image[AOA_SEL_CONFIG_INFO*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_config_info;
  assign aoa_host_image[AOA_SEL_CTRL*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_ctrl;
  assign aoa_host_image[AOA_SEL_SOFT_RESET*AOA_APB_DATA_W+:AOA_APB_DATA_W] = {AOA_APB_DATA_W{1'b0}};
  assign aoa_host_image[AOA_SEL_STATUS*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_status;
  assign aoa_host_image[AOA_SEL_IRQ_STATUS*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_irq_status;
  assign aoa_host_image[AOA_SEL_IRQ_ENABLE*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_irq_enable;
  assign aoa_host_image[AOA_SEL_FE_CFG*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_fe_cfg;
  assign aoa_host_image[AOA_SEL_ACQ_CFG0*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_acq_cfg0;
  assign aoa_host_image[AOA_SEL_ACQ_CFG1*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_acq_cfg1;
  assign aoa_host_image[AOA_SEL_ANGLE_CFG*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_angle_cfg;
  assign aoa_host_image[AOA_SEL_SPAN*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_span;
  assign aoa_host_image[AOA_SEL_OFFSET*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_offset;
  assign aoa_host_image[AOA_SEL_TAG*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_tag;
  assign aoa_host_image[AOA_SEL_CAL_CFG*AOA_APB_DATA_W+:AOA_APB_DATA_W] = aoa_host_image_cal_cfg;
  assign aoa_host_image[AOA_SEL_CAL_CTRL*AOA_APB_DATA_W+:AOA_APB_DATA_W] = {AOA_APB_DATA_W{1'b0}};
  assign aoa_host_image[AOA_SEL_CAL_STATUS*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_cal_status;
  assign aoa_host_image[AOA_SEL_TIME_LOAD_LO*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_time_load_lo;
  assign aoa_host_image[AOA_SEL_TIME_LOAD_HI*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_time_load_hi;
  assign aoa_host_image[AOA_SEL_TIME_LOAD*AOA_APB_DATA_W+:AOA_APB_DATA_W] = {AOA_APB_DATA_W{1'b0}};
  assign aoa_host_image[AOA_SEL_TIME_SNAP_LO*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      sys_time[AOA_APB_DATA_W-1:0];
  assign aoa_host_image[AOA_SEL_TIME_SNAP_HI*AOA_APB_DATA_W+:AOA_APB_DATA_W] =
      aoa_host_image_time_snap_hi;
  assign aoa_host_image[AOA_SEL_FIFO_STATUS*AOA_APB_DATA_W+:(AOA_ENTRY_WORDS+1)*AOA_APB_DATA_W] =
      {((AOA_ENTRY_WORDS + 1) * AOA_APB_DATA_W) {1'b0}};
  assign aoa_host_image[AOA_SEL_CODE*AOA_APB_DATA_W+:AOA_CODE_WORDS*AOA_APB_DATA_W] = host_code;

  generate
    for (word = 0; word < AOA_TABLE_ENTRIES; word = word + 1) begin : g_table_image
      assign aoa_host_image[(AOA_SEL_TABLE+word)*AOA_APB_DATA_W+:AOA_APB_DATA_W] = {
        {(AOA_APB_DATA_W - AOA_TABLE_VALUE_W) {1'b0}}, cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W]
      };
    end
  endgenerate

  // read mux, the select was decoded in the setup phase
  always @(*) begin : read_mux
    integer source;
    aoa_host_regs_rdata = {AOA_APB_DATA_W{1'b0}};
    for (source = 0; source < AOA_SELECTS; source = source + 1) begin
      aoa_host_regs_rdata = aoa_host_regs_rdata | ({AOA_APB_DATA_W{aoa_host_select[source]}} &
          aoa_host_image[source*AOA_APB_DATA_W+:AOA_APB_DATA_W]);
    end
  end

  // byte-strobe merges
  // Every register merges the strobed bytes with its own image, which keeps
  // the address decode in front of the write enables only.
  assign aoa_host_merged_ctrl = (aoa_host_image_ctrl & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_irq_enable = (aoa_host_image_irq_enable & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_fe_cfg = (aoa_host_image_fe_cfg & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_acq_cfg0 = (aoa_host_image_acq_cfg0 & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_acq_cfg1 = (aoa_host_image_acq_cfg1 & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_angle_cfg = (aoa_host_image_angle_cfg & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_span = (aoa_host_image_span & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_offset = (aoa_host_image_offset & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_cal_cfg = (aoa_host_image_cal_cfg & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_time_load_lo = (aoa_host_image_time_load_lo & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);
  assign aoa_host_merged_time_load_hi = (aoa_host_image_time_load_hi & ~aoa_host_wmask) |
      (aoa_host_wdata & aoa_host_wmask);

  // A zero in M, K or the minimum summed symbols is stored as the reset
  // value, so the units and a read both see the count in use.
  assign aoa_host_det_symbols_written =
      aoa_host_merged_acq_cfg0[AOA_ACQ_CFG0_DET_SYMBOLS_LSB+:AOA_ACQ_CFG0_DET_SYMBOLS_W];
  assign aoa_host_cfo_symbols_written =
      aoa_host_merged_acq_cfg0[AOA_ACQ_CFG0_CFO_SYMBOLS_LSB+:AOA_ACQ_CFG0_CFO_SYMBOLS_W];
  assign aoa_host_min_symbols_written =
      aoa_host_merged_acq_cfg1[AOA_ACQ_CFG1_MIN_SYMBOLS_LSB+:AOA_ACQ_CFG1_MIN_SYMBOLS_W];

  // read/write configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rx_enable <= 1'b0;
      aoa_host_irq_enable <= {AOA_IRQ_W{1'b0}};
      cfg_dc_shift <= AOA_DC_SHIFT_RESET;
      cfg_det_factor <= AOA_DET_FACTOR_RESET;
      cfg_det_symbols <= AOA_DET_SYMBOLS_RESET;
      cfg_cfo_symbols <= AOA_CFO_SYMBOLS_RESET;
      cfg_drift_ratio <= AOA_DRIFT_RATIO_RESET;
      cfg_marker_frac <= AOA_MARKER_FRAC_RESET;
      cfg_min_symbols <= AOA_MIN_SYMBOLS_RESET;
      cfg_noise_factor <= AOA_NOISE_FACTOR_RESET;
      cfg_peak_frac <= AOA_PEAK_FRAC_RESET;
      cfg_span_lo <= AOA_SPAN_LO_RESET;
      cfg_span_hi <= AOA_SPAN_HI_RESET;
      cfg_cal_expect <= {AOA_PHASE_W{1'b0}};
      cfg_cal_frames <= {AOA_CAL_FRAMES_W{1'b0}};
      aoa_host_time_load_lo <= {AOA_TIME_LOAD_LO_W{1'b0}};
      aoa_host_time_load_hi <= {AOA_TIME_HI_W{1'b0}};
    end else if (aoa_host_update) begin
      if (aoa_host_select[AOA_SEL_CTRL]) begin
        cfg_rx_enable <= aoa_host_merged_ctrl[AOA_CTRL_RX_ENABLE_BIT];
      end
      if (aoa_host_select[AOA_SEL_IRQ_ENABLE]) begin
        aoa_host_irq_enable <= aoa_host_merged_irq_enable[AOA_IRQ_W-1:0];
      end
      if (aoa_host_select[AOA_SEL_FE_CFG]) begin
        cfg_dc_shift <= aoa_host_merged_fe_cfg[AOA_FE_CFG_DC_SHIFT_LSB+:AOA_FE_CFG_DC_SHIFT_W];
      end
      if (aoa_host_select[AOA_SEL_ACQ_CFG0]) begin
        cfg_det_factor <=
            aoa_host_merged_acq_cfg0[AOA_ACQ_CFG0_DET_FACTOR_LSB+:AOA_ACQ_CFG0_DET_FACTOR_W];
        cfg_det_symbols <= (aoa_host_det_symbols_written == {AOA_ACQ_CFG0_DET_SYMBOLS_W{1'b0}}) ?
            AOA_DET_SYMBOLS_RESET : aoa_host_det_symbols_written;
        cfg_cfo_symbols <= (aoa_host_cfo_symbols_written == {AOA_ACQ_CFG0_CFO_SYMBOLS_W{1'b0}}) ?
            AOA_CFO_SYMBOLS_RESET : aoa_host_cfo_symbols_written;
        cfg_drift_ratio <=
            aoa_host_merged_acq_cfg0[AOA_ACQ_CFG0_DRIFT_RATIO_LSB+:AOA_ACQ_CFG0_DRIFT_RATIO_W];
      end
      if (aoa_host_select[AOA_SEL_ACQ_CFG1]) begin
        cfg_marker_frac <=
            aoa_host_merged_acq_cfg1[AOA_ACQ_CFG1_MARKER_FRAC_LSB+:AOA_ACQ_CFG1_MARKER_FRAC_W];
        cfg_min_symbols <= (aoa_host_min_symbols_written == {SYM_COUNT_W{1'b0}}) ?
            AOA_MIN_SYMBOLS_RESET : aoa_host_min_symbols_written;
      end
      if (aoa_host_select[AOA_SEL_ANGLE_CFG]) begin
        cfg_noise_factor <= aoa_host_merged_angle_cfg[AOA_ANGLE_CFG_NOISE_FACTOR_LSB+:
            AOA_ANGLE_CFG_NOISE_FACTOR_W];
        cfg_peak_frac <=
            aoa_host_merged_angle_cfg[AOA_ANGLE_CFG_PEAK_FRAC_LSB+:AOA_ANGLE_CFG_PEAK_FRAC_W];
      end
      if (aoa_host_select[AOA_SEL_SPAN]) begin
        cfg_span_lo <= aoa_host_merged_span[AOA_SPAN_LO_LSB+:AOA_SPAN_LO_W];
        cfg_span_hi <= aoa_host_merged_span[AOA_SPAN_HI_LSB+:AOA_SPAN_HI_W];
      end
      if (aoa_host_select[AOA_SEL_CAL_CFG]) begin
        cfg_cal_expect <= aoa_host_merged_cal_cfg[AOA_CAL_CFG_EXPECT_LSB+:AOA_CAL_CFG_EXPECT_W];
        cfg_cal_frames <= aoa_host_merged_cal_cfg[AOA_CAL_CFG_FRAMES_LSB+:AOA_CAL_CFG_FRAMES_W];
      end
      if (aoa_host_select[AOA_SEL_TIME_LOAD_LO]) begin
        aoa_host_time_load_lo <=
            aoa_host_merged_time_load_lo[AOA_TIME_LOAD_LO_LSB+:AOA_TIME_LOAD_LO_W];
      end
      if (aoa_host_select[AOA_SEL_TIME_LOAD_HI]) begin
        aoa_host_time_load_hi <= aoa_host_merged_time_load_hi[AOA_TIME_HI_LSB+:AOA_TIME_HI_W];
      end
    end
  end

  // offset, the end of a calibration wins over a host write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_offset <= {AOA_PHASE_W{1'b0}};
    end else if (aoa_cal_done) begin
      cfg_offset <= aoa_cal_offset;
    end else if (aoa_host_update && aoa_host_select[AOA_SEL_OFFSET]) begin
      cfg_offset <= aoa_host_merged_offset[AOA_OFFSET_PHASE_LSB+:AOA_OFFSET_PHASE_W];
    end
  end

  // tag counter
  // A write loads the counter over a push of the same cycle, and that push
  // has already taken the old value into its entry. A write without the
  // strobe of byte 0 changes nothing, so the push still counts.
  assign aoa_host_tag_load = aoa_host_update & aoa_host_select[AOA_SEL_TAG] &
      aoa_host_wmask[AOA_TAG_VALUE_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tag <= {TAG_W{1'b0}};
    end else if (aoa_host_tag_load) begin
      host_tag <= aoa_host_wdata[AOA_TAG_VALUE_LSB+:AOA_TAG_VALUE_W];
    end else if (aoa_result_push) begin
      host_tag <= host_tag + 1'b1;
    end
  end

  // table entries
  generate
    for (word = 0; word < AOA_TABLE_ENTRIES; word = word + 1) begin : g_table
      wire [AOA_TABLE_VALUE_W-1:0] aoa_host_merged_entry =
          (cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W] &
          ~aoa_host_wmask[AOA_TABLE_VALUE_LSB+:AOA_TABLE_VALUE_W]) |
          (aoa_host_wdata[AOA_TABLE_VALUE_LSB+:AOA_TABLE_VALUE_W] &
          aoa_host_wmask[AOA_TABLE_VALUE_LSB+:AOA_TABLE_VALUE_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W] <= {AOA_ANGLE_W{1'b0}};
        end else if (aoa_host_update && aoa_host_select[AOA_SEL_TABLE+word]) begin
          cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W] <= aoa_host_merged_entry;
        end
      end
    end
  endgenerate

  // code words, refused under the guard
  generate
    for (word = 0; word < AOA_CODE_WORDS; word = word + 1) begin : g_code
      wire [AOA_APB_DATA_W-1:0] aoa_host_merged_code =
          (host_code[word*AOA_APB_DATA_W+:AOA_APB_DATA_W] & ~aoa_host_wmask) |
          (aoa_host_wdata & aoa_host_wmask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_code[word*AOA_APB_DATA_W+:AOA_APB_DATA_W] <= {AOA_APB_DATA_W{1'b0}};
        end else if (aoa_host_code_update && aoa_host_select[AOA_SEL_CODE+word]) begin
          host_code[word*AOA_APB_DATA_W+:AOA_APB_DATA_W] <= aoa_host_merged_code;
        end
      end
    end
  endgenerate

  // one-cycle requests in the cycle after the access completes
  assign aoa_host_soft_reset = aoa_host_update & aoa_host_select[AOA_SEL_SOFT_RESET];
  assign aoa_host_cal_ctrl   = aoa_host_update & aoa_host_select[AOA_SEL_CAL_CTRL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rx_reset <= 1'b0;
      host_fifo_flush <= 1'b0;
      host_cal_start <= 1'b0;
      host_cal_abort <= 1'b0;
      host_tb_load <= 1'b0;
      aoa_host_time_snap_hi <= {AOA_TIME_HI_W{1'b0}};
    end else begin
      host_rx_reset <= aoa_host_soft_reset & aoa_host_wdata[AOA_SRST_RX_BIT];
      host_fifo_flush <= aoa_host_soft_reset & aoa_host_wdata[AOA_SRST_FIFO_FLUSH_BIT];
      host_cal_start <= aoa_host_cal_ctrl & aoa_host_wdata[AOA_CAL_CTRL_START_BIT] &
          ~aoa_host_wdata[AOA_CAL_CTRL_ABORT_BIT];
      host_cal_abort <= aoa_host_cal_ctrl & aoa_host_wdata[AOA_CAL_CTRL_ABORT_BIT];
      host_tb_load <= aoa_host_update & aoa_host_select[AOA_SEL_TIME_LOAD];
      if (aoa_host_read_done && aoa_host_select[AOA_SEL_TIME_SNAP_LO]) begin
        aoa_host_time_snap_hi <= sys_time[TIME_W-1:AOA_APB_DATA_W];
      end
    end
  end

  assign host_tb_load_value = {aoa_host_time_load_hi, aoa_host_time_load_lo};

  // interrupts, a set wins over a clear of the same cycle
  assign aoa_host_irq_set[AOA_IRQ_RESULT_BIT] = aoa_host_fifo_accept;
  assign aoa_host_irq_set[AOA_IRQ_ERROR_BIT] = aoa_host_fifo_accept_error;
  assign aoa_host_irq_set[AOA_IRQ_DROP_BIT] = aoa_host_fifo_drop;
  assign aoa_host_irq_set[AOA_IRQ_CAL_DONE_BIT] = aoa_cal_done;
  assign aoa_host_irq_clear = {AOA_IRQ_W{aoa_host_update & aoa_host_select[AOA_SEL_IRQ_STATUS]}} &
      aoa_host_wdata[AOA_IRQ_W-1:0] & aoa_host_wmask[AOA_IRQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_irq_status <= {AOA_IRQ_W{1'b0}};
    end else begin
      aoa_host_irq_status <= (aoa_host_irq_status & ~aoa_host_irq_clear) | aoa_host_irq_set;
    end
  end

  assign irq = |(aoa_host_irq_status & aoa_host_irq_enable);

endmodule
