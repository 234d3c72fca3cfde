// APB4 register file of the host interface.
// We register the address, direction, data and strobes of every cycle, so the
// access phase decodes from flops what the setup phase presented. Reads return
// the register value in the access cycle, and writes, pulses and errors take
// effect at the edge that completes it. A write of RNG_HI or PREDICT_REQ loads
// the command register from its setup phase on, and the access waits until
// the ranging unit takes the command, so the two handshakes complete in one
// cycle.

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
  output reg [APB_DATA_W-1:0] prdata;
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
  output reg host_fifo_flush;
  output wire host_fifo_overflow_clear;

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

  // code and requests
  output reg [CODE_W-1:0] host_code;
  output reg host_code_commit;
  output reg host_rx_reset;
  output reg host_tx_abort;
  output reg [CTRL_COUNT-1:0] host_trk_clear;
  output reg host_tb_load;
  output wire [TIME_CYCLE_W-1:0] host_tb_load_value;
  output reg host_rx_tag_load;
  output wire [TAG_W-1:0] host_rx_tag_value;
  output reg host_tx_req;
  output wire [TIME_W-1:0] host_tx_time;
  output reg [SYM_COUNT_W-1:0] host_tx_symbols;
  output reg [TAG_W-1:0] host_tx_tag;

  // command stream to ranging
  output reg host_cmd_valid;
  input wire rng_cmd_ready;
  output reg host_cmd_type;
  output reg [CTRL_ID_W-1:0] host_cmd_ctrl;
  output reg [CTRL_COUNT-1:0] host_cmd_mask;
  output reg [TAG_W-1:0] host_cmd_poll_tag;
  output reg [TAG_W-1:0] host_cmd_reply_tag;
  output reg [TAG_W-1:0] host_cmd_final_tag;
  output reg [TIME_W-1:0] host_cmd_rx1;
  output reg [TIME_W-1:0] host_cmd_tx2;
  output reg [TIME_W-1:0] host_cmd_rx3;
  output reg [TIME_W-1:0] host_cmd_tp;

  localparam WORD_ADDR_W = APB_ADDR_W - 2;
  localparam integer EIGHTH_N_VALUE = FFT_N / 8;
  localparam [INDEX_W-1:0] EIGHTH_N = EIGHTH_N_VALUE[INDEX_W-1:0];
  localparam integer LOG2N_VALUE = LOG2N;
  localparam integer CTRL_COUNT_VALUE = CTRL_COUNT;
  localparam integer ACC_WIDTH_VALUE = ACC_WIDTH;
  localparam integer FIFO_DEPTH_VALUE = FIFO_DEPTH;
  localparam [INFO_FIELD_W-1:0] INFO_LOG2N = LOG2N_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_CTRL_COUNT = CTRL_COUNT_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_ACC_WIDTH = ACC_WIDTH_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_FIFO_DEPTH = FIFO_DEPTH_VALUE[INFO_FIELD_W-1:0];
  localparam [APB_ADDR_W-1:0] CODE_PAGE_VALUE = REG_CODE_BASE >> (CODE_INDEX_W + 2);
  localparam [WORD_ADDR_W-CODE_INDEX_W-1:0] CODE_PAGE = CODE_PAGE_VALUE[WORD_ADDR_W-CODE_INDEX_W-1:0];

  // read sources, one select bit each
  localparam READ_ID = 0;
  localparam READ_CONFIG_INFO = 1;
  localparam READ_CTRL = 2;
  localparam READ_STATUS = 3;
  localparam READ_IRQ_STATUS = 4;
  localparam READ_IRQ_ENABLE = 5;
  localparam READ_FE_CFG = 6;
  localparam READ_ACQ_CFG0 = 7;
  localparam READ_ACQ_CFG1 = 8;
  localparam READ_ACQ_CFG2 = 9;
  localparam READ_FPD_CFG = 10;
  localparam READ_ANT_DELAY = 11;
  localparam READ_TX_CFG = 12;
  localparam READ_RX_TAG = 13;
  localparam READ_TIME_LOAD_LO = 14;
  localparam READ_TIME_LOAD_HI = 15;
  localparam READ_TIME_SNAP_LO = 16;
  localparam READ_TIME_SNAP_HI = 17;
  localparam READ_TX_TIME_LO = 18;
  localparam READ_TX_TIME_HI = 19;
  localparam READ_TRK_ALPHA = 20;
  localparam READ_TRK_BETA = 21;
  localparam READ_TRK_DT_LIMIT = 22;
  localparam READ_PRES_TIME_LO = 23;
  localparam READ_PRES_TIME_HI = 24;
  localparam READ_RNG_CMD = 25;
  localparam READ_RNG_RX1 = 26;
  localparam READ_RNG_TX2 = 27;
  localparam READ_RNG_RX3 = 28;
  localparam READ_RNG_HI = 29;
  localparam READ_FIFO_STATUS = 30;
  localparam READ_FIFO_DATA0 = 31;
  localparam READ_FIFO_DATA1 = 32;
  localparam READ_FIFO_DATA2 = 33;
  localparam READ_FIFO_DATA3 = 34;
  localparam READ_RX_PEAK = 35;
  localparam READ_RX_CFO = 36;
  localparam READ_CODE = 37;
  localparam READ_SOURCES = READ_CODE + CODE_WORDS;

  // access phase
  reg host_apb_live;
  reg [CODE_INDEX_W-1:0] host_apb_code_index;
  reg host_apb_write;
  reg [APB_DATA_W-1:0] host_apb_wdata;
  reg [APB_STRB_W-1:0] host_apb_strobe;
  wire [WORD_ADDR_W-1:0] host_apb_setup_word;
  wire host_apb_setup_code_hit;
  reg host_apb_setup_mapped;
  reg host_apb_setup_read_only;
  wire host_apb_setup_command;
  wire [RNG_HI_W-1:0] host_cmd_hi_merged;
  wire [RNG_HI_W-1:0] host_cmd_mask_live;
  wire host_apb_access;
  wire host_apb_error;
  wire host_apb_commit;
  wire host_apb_commit_write;
  wire host_apb_commit_read;
  wire host_apb_update;
  wire [APB_DATA_W-1:0] host_apb_mask;

  // decode
  reg [READ_SOURCES-1:0] host_apb_setup_read;
  reg [READ_SOURCES-1:0] host_apb_read;
  wire [READ_SOURCES*APB_DATA_W-1:0] host_apb_read_image;
  reg host_apb_refused;
  reg host_apb_guarded;
  reg host_apb_code_hit;
  wire host_apb_command_hit;
  reg host_apb_hit_ctrl;
  reg host_apb_hit_soft_reset;
  reg host_apb_hit_irq_status;
  reg host_apb_hit_irq_enable;
  reg host_apb_hit_fe_cfg;
  reg host_apb_hit_acq_cfg0;
  reg host_apb_hit_acq_cfg1;
  reg host_apb_hit_acq_cfg2;
  reg host_apb_hit_fpd_cfg;
  reg host_apb_hit_ant_delay;
  reg host_apb_hit_tx_cfg;
  reg host_apb_hit_rx_tag;
  reg host_apb_hit_code_commit;
  reg host_apb_hit_time_load_lo;
  reg host_apb_hit_time_load_hi;
  reg host_apb_hit_time_load;
  reg host_apb_hit_time_snap_lo;
  reg host_apb_hit_tx_time_lo;
  reg host_apb_hit_tx_time_hi;
  reg host_apb_hit_tx_req;
  reg host_apb_hit_trk_alpha;
  reg host_apb_hit_trk_beta;
  reg host_apb_hit_trk_dt_limit;
  reg host_apb_hit_pres_time_lo;
  reg host_apb_hit_pres_time_hi;
  reg host_apb_hit_predict_req;
  reg host_apb_hit_rng_cmd;
  reg host_apb_hit_rng_rx1;
  reg host_apb_hit_rng_tx2;
  reg host_apb_hit_rng_rx3;
  reg host_apb_hit_rng_hi;
  reg host_apb_hit_fifo_status;
  reg host_apb_hit_fifo_data3;

  // stored fields without an output of their own
  reg [CTRL_W-1:0] host_reg_ctrl;
  reg [IRQ_W-1:0] host_reg_irq_status;
  reg [IRQ_W-1:0] host_reg_irq_enable;
  reg [RX_TAG_TAG_W-1:0] host_reg_rx_tag;
  reg [TIME_LOAD_LO_W-1:0] host_reg_time_load_lo;
  reg [TIME_HI_W-1:0] host_reg_time_load_hi;
  reg [TIME_HI_W-1:0] host_reg_time_snap_hi;
  reg [APB_DATA_W-1:0] host_reg_tx_time_lo;
  reg [TIME_HI_W-1:0] host_reg_tx_time_hi;
  reg [APB_DATA_W-1:0] host_reg_pres_time_lo;
  reg [TIME_HI_W-1:0] host_reg_pres_time_hi;
  reg [TIME_W-1:0] host_reg_tp;
  reg [RNG_CMD_CTRL_W-1:0] host_reg_rng_ctrl;
  reg [3*TAG_W-1:0] host_reg_rng_tags;
  reg [APB_DATA_W-1:0] host_reg_rng_rx1;
  reg [APB_DATA_W-1:0] host_reg_rng_tx2;
  reg [APB_DATA_W-1:0] host_reg_rng_rx3;
  reg [RNG_HI_W-1:0] host_reg_rng_hi;
  reg host_reg_spectrum_busy;

  // The front end spreads cfg_dc_shift and cfg_gain over a large fan-out, so
  // reads take a copy of their own to stay off that buffer tree.
  reg [DC_SHIFT_W-1:0] host_reg_dc_shift_copy;
  reg [GAIN_W-1:0] host_reg_gain_copy;

  // register images as read
  wire [APB_DATA_W-1:0] host_val_config_info;
  wire [APB_DATA_W-1:0] host_val_ctrl;
  wire [APB_DATA_W-1:0] host_val_status;
  wire [APB_DATA_W-1:0] host_val_irq_status;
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
  wire [APB_DATA_W-1:0] host_val_time_snap_hi;
  wire [APB_DATA_W-1:0] host_val_tx_time_hi;
  wire [APB_DATA_W-1:0] host_val_trk_alpha;
  wire [APB_DATA_W-1:0] host_val_trk_beta;
  wire [APB_DATA_W-1:0] host_val_pres_time_hi;
  wire [APB_DATA_W-1:0] host_val_rng_cmd;
  wire [APB_DATA_W-1:0] host_val_rng_hi;
  wire [APB_DATA_W-1:0] host_val_fifo_status;
  wire [APB_DATA_W-1:0] host_val_rx_peak;
  wire [APB_DATA_W-1:0] host_val_rx_cfo;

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

  wire host_code_guard;
  wire [IRQ_W-1:0] host_irq_set;
  wire [IRQ_W-1:0] host_irq_clear;
  wire host_cmd_load;
  wire host_cmd_taken;

  genvar word;

  // live one cycle after reset, so pready stays low until then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_live <= 1'b0;
    end else begin
      host_apb_live <= 1'b1;
    end
  end

  assign host_apb_setup_word = paddr[APB_ADDR_W-1:2];
  assign host_apb_setup_code_hit = (host_apb_setup_word[WORD_ADDR_W-1:CODE_INDEX_W] == CODE_PAGE);

  // transfer registers
  // The bus holds paddr, pwrite, pwdata and pstrb from the setup phase to
  // the end of the access phase, so the copy taken at every edge is the
  // transfer's own in each of its access cycles. Only psel and penable are
  // used live there, which keeps the address decode off the input paths.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_code_index <= {CODE_INDEX_W{1'b0}};
      host_apb_write <= 1'b0;
      host_apb_wdata <= {APB_DATA_W{1'b0}};
      host_apb_strobe <= {APB_STRB_W{1'b0}};
    end else begin
      host_apb_code_index <= host_apb_setup_word[CODE_INDEX_W-1:0];
      host_apb_write <= pwrite;
      host_apb_wdata <= pwdata;
      host_apb_strobe <= pstrb;
    end
  end

  // address decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_read <= {READ_SOURCES{1'b0}};
      host_apb_refused <= 1'b0;
      host_apb_guarded <= 1'b0;
      host_apb_code_hit <= 1'b0;
      host_apb_hit_ctrl <= 1'b0;
      host_apb_hit_soft_reset <= 1'b0;
      host_apb_hit_irq_status <= 1'b0;
      host_apb_hit_irq_enable <= 1'b0;
      host_apb_hit_fe_cfg <= 1'b0;
      host_apb_hit_acq_cfg0 <= 1'b0;
      host_apb_hit_acq_cfg1 <= 1'b0;
      host_apb_hit_acq_cfg2 <= 1'b0;
      host_apb_hit_fpd_cfg <= 1'b0;
      host_apb_hit_ant_delay <= 1'b0;
      host_apb_hit_tx_cfg <= 1'b0;
      host_apb_hit_rx_tag <= 1'b0;
      host_apb_hit_code_commit <= 1'b0;
      host_apb_hit_time_load_lo <= 1'b0;
      host_apb_hit_time_load_hi <= 1'b0;
      host_apb_hit_time_load <= 1'b0;
      host_apb_hit_time_snap_lo <= 1'b0;
      host_apb_hit_tx_time_lo <= 1'b0;
      host_apb_hit_tx_time_hi <= 1'b0;
      host_apb_hit_tx_req <= 1'b0;
      host_apb_hit_trk_alpha <= 1'b0;
      host_apb_hit_trk_beta <= 1'b0;
      host_apb_hit_trk_dt_limit <= 1'b0;
      host_apb_hit_pres_time_lo <= 1'b0;
      host_apb_hit_pres_time_hi <= 1'b0;
      host_apb_hit_predict_req <= 1'b0;
      host_apb_hit_rng_cmd <= 1'b0;
      host_apb_hit_rng_rx1 <= 1'b0;
      host_apb_hit_rng_tx2 <= 1'b0;
      host_apb_hit_rng_rx3 <= 1'b0;
      host_apb_hit_rng_hi <= 1'b0;
      host_apb_hit_fifo_status <= 1'b0;
      host_apb_hit_fifo_data3 <= 1'b0;
    end else begin
      host_apb_read <= host_apb_setup_read;
      host_apb_refused <= ~host_apb_setup_mapped | (pwrite & host_apb_setup_read_only);
      host_apb_guarded <= pwrite & (host_apb_setup_code_hit |
          (host_apb_setup_word == REG_CODE_COMMIT[APB_ADDR_W-1:2]));
      host_apb_code_hit <= host_apb_setup_code_hit;
      host_apb_hit_ctrl <= (host_apb_setup_word == REG_CTRL[APB_ADDR_W-1:2]);
      host_apb_hit_soft_reset <= (host_apb_setup_word == REG_SOFT_RESET[APB_ADDR_W-1:2]);
      host_apb_hit_irq_status <= (host_apb_setup_word == REG_IRQ_STATUS[APB_ADDR_W-1:2]);
      host_apb_hit_irq_enable <= (host_apb_setup_word == REG_IRQ_ENABLE[APB_ADDR_W-1:2]);
      host_apb_hit_fe_cfg <= (host_apb_setup_word == REG_FE_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg0 <= (host_apb_setup_word == REG_ACQ_CFG0[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg1 <= (host_apb_setup_word == REG_ACQ_CFG1[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg2 <= (host_apb_setup_word == REG_ACQ_CFG2[APB_ADDR_W-1:2]);
      host_apb_hit_fpd_cfg <= (host_apb_setup_word == REG_FPD_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_ant_delay <= (host_apb_setup_word == REG_ANT_DELAY[APB_ADDR_W-1:2]);
      host_apb_hit_tx_cfg <= (host_apb_setup_word == REG_TX_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_rx_tag <= (host_apb_setup_word == REG_RX_TAG[APB_ADDR_W-1:2]);
      host_apb_hit_code_commit <= (host_apb_setup_word == REG_CODE_COMMIT[APB_ADDR_W-1:2]);
      host_apb_hit_time_load_lo <= (host_apb_setup_word == REG_TIME_LOAD_LO[APB_ADDR_W-1:2]);
      host_apb_hit_time_load_hi <= (host_apb_setup_word == REG_TIME_LOAD_HI[APB_ADDR_W-1:2]);
      host_apb_hit_time_load <= (host_apb_setup_word == REG_TIME_LOAD[APB_ADDR_W-1:2]);
      host_apb_hit_time_snap_lo <= (host_apb_setup_word == REG_TIME_SNAP_LO[APB_ADDR_W-1:2]);
      host_apb_hit_tx_time_lo <= (host_apb_setup_word == REG_TX_TIME_LO[APB_ADDR_W-1:2]);
      host_apb_hit_tx_time_hi <= (host_apb_setup_word == REG_TX_TIME_HI[APB_ADDR_W-1:2]);
      host_apb_hit_tx_req <= (host_apb_setup_word == REG_TX_REQ[APB_ADDR_W-1:2]);
      host_apb_hit_trk_alpha <= (host_apb_setup_word == REG_TRK_ALPHA[APB_ADDR_W-1:2]);
      host_apb_hit_trk_beta <= (host_apb_setup_word == REG_TRK_BETA[APB_ADDR_W-1:2]);
      host_apb_hit_trk_dt_limit <= (host_apb_setup_word == REG_TRK_DT_LIMIT[APB_ADDR_W-1:2]);
      host_apb_hit_pres_time_lo <= (host_apb_setup_word == REG_PRES_TIME_LO[APB_ADDR_W-1:2]);
      host_apb_hit_pres_time_hi <= (host_apb_setup_word == REG_PRES_TIME_HI[APB_ADDR_W-1:2]);
      host_apb_hit_predict_req <= (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]);
      host_apb_hit_rng_cmd <= (host_apb_setup_word == REG_RNG_CMD[APB_ADDR_W-1:2]);
      host_apb_hit_rng_rx1 <= (host_apb_setup_word == REG_RNG_RX1[APB_ADDR_W-1:2]);
      host_apb_hit_rng_tx2 <= (host_apb_setup_word == REG_RNG_TX2[APB_ADDR_W-1:2]);
      host_apb_hit_rng_rx3 <= (host_apb_setup_word == REG_RNG_RX3[APB_ADDR_W-1:2]);
      host_apb_hit_rng_hi <= (host_apb_setup_word == REG_RNG_HI[APB_ADDR_W-1:2]);
      host_apb_hit_fifo_status <= (host_apb_setup_word == REG_FIFO_STATUS[APB_ADDR_W-1:2]);
      host_apb_hit_fifo_data3 <= (host_apb_setup_word == REG_FIFO_DATA3[APB_ADDR_W-1:2]);
    end
  end

  // access phase
  assign host_apb_access = psel & penable;
  assign host_apb_mask = {
    {8{host_apb_strobe[3]}},
    {8{host_apb_strobe[2]}},
    {8{host_apb_strobe[1]}},
    {8{host_apb_strobe[0]}}
  };

  assign host_apb_command_hit = host_apb_hit_rng_hi | host_apb_hit_predict_req;

  // mapped and read-only flags of the presented address
  always @(*) begin
    host_apb_setup_mapped = 1'b1;
    host_apb_setup_read_only = 1'b0;
    case ({
      host_apb_setup_word, 2'b00
    })
      REG_ID,
      REG_CONFIG_INFO,
      REG_STATUS,
      REG_TIME_SNAP_LO,
      REG_TIME_SNAP_HI,
      REG_FIFO_DATA0,
      REG_FIFO_DATA1,
      REG_FIFO_DATA2,
      REG_FIFO_DATA3,
      REG_RX_PEAK,
      REG_RX_CFO:
      host_apb_setup_read_only = 1'b1;
      REG_CTRL,
      REG_SOFT_RESET,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_FE_CFG,
      REG_ACQ_CFG0,
      REG_ACQ_CFG1,
      REG_ACQ_CFG2,
      REG_FPD_CFG,
      REG_ANT_DELAY,
      REG_TX_CFG,
      REG_RX_TAG,
      REG_CODE_COMMIT,
      REG_TIME_LOAD_LO,
      REG_TIME_LOAD_HI,
      REG_TIME_LOAD,
      REG_TX_TIME_LO,
      REG_TX_TIME_HI,
      REG_TX_REQ,
      REG_TRK_ALPHA,
      REG_TRK_BETA,
      REG_TRK_DT_LIMIT,
      REG_PRES_TIME_LO,
      REG_PRES_TIME_HI,
      REG_PREDICT_REQ,
      REG_RNG_CMD,
      REG_RNG_RX1,
      REG_RNG_TX2,
      REG_RNG_RX3,
      REG_RNG_HI,
      REG_FIFO_STATUS:
      host_apb_setup_mapped = 1'b1;
      default: host_apb_setup_mapped = host_apb_setup_code_hit;
    endcase
  end

  // read select of the presented address
  // We decode it in the setup phase, so the access phase only ANDs and ORs
  // register values onto prdata. The output delay leaves prdata about half
  // the cycle.
  always @(*) begin
    host_apb_setup_read = {READ_SOURCES{1'b0}};
    case ({
      host_apb_setup_word, 2'b00
    })
      REG_ID: host_apb_setup_read[READ_ID] = 1'b1;
      REG_CONFIG_INFO: host_apb_setup_read[READ_CONFIG_INFO] = 1'b1;
      REG_CTRL: host_apb_setup_read[READ_CTRL] = 1'b1;
      REG_STATUS: host_apb_setup_read[READ_STATUS] = 1'b1;
      REG_IRQ_STATUS: host_apb_setup_read[READ_IRQ_STATUS] = 1'b1;
      REG_IRQ_ENABLE: host_apb_setup_read[READ_IRQ_ENABLE] = 1'b1;
      REG_FE_CFG: host_apb_setup_read[READ_FE_CFG] = 1'b1;
      REG_ACQ_CFG0: host_apb_setup_read[READ_ACQ_CFG0] = 1'b1;
      REG_ACQ_CFG1: host_apb_setup_read[READ_ACQ_CFG1] = 1'b1;
      REG_ACQ_CFG2: host_apb_setup_read[READ_ACQ_CFG2] = 1'b1;
      REG_FPD_CFG: host_apb_setup_read[READ_FPD_CFG] = 1'b1;
      REG_ANT_DELAY: host_apb_setup_read[READ_ANT_DELAY] = 1'b1;
      REG_TX_CFG: host_apb_setup_read[READ_TX_CFG] = 1'b1;
      REG_RX_TAG: host_apb_setup_read[READ_RX_TAG] = 1'b1;
      REG_TIME_LOAD_LO: host_apb_setup_read[READ_TIME_LOAD_LO] = 1'b1;
      REG_TIME_LOAD_HI: host_apb_setup_read[READ_TIME_LOAD_HI] = 1'b1;
      REG_TIME_SNAP_LO: host_apb_setup_read[READ_TIME_SNAP_LO] = 1'b1;
      REG_TIME_SNAP_HI: host_apb_setup_read[READ_TIME_SNAP_HI] = 1'b1;
      REG_TX_TIME_LO: host_apb_setup_read[READ_TX_TIME_LO] = 1'b1;
      REG_TX_TIME_HI: host_apb_setup_read[READ_TX_TIME_HI] = 1'b1;
      REG_TRK_ALPHA: host_apb_setup_read[READ_TRK_ALPHA] = 1'b1;
      REG_TRK_BETA: host_apb_setup_read[READ_TRK_BETA] = 1'b1;
      REG_TRK_DT_LIMIT: host_apb_setup_read[READ_TRK_DT_LIMIT] = 1'b1;
      REG_PRES_TIME_LO: host_apb_setup_read[READ_PRES_TIME_LO] = 1'b1;
      REG_PRES_TIME_HI: host_apb_setup_read[READ_PRES_TIME_HI] = 1'b1;
      REG_RNG_CMD: host_apb_setup_read[READ_RNG_CMD] = 1'b1;
      REG_RNG_RX1: host_apb_setup_read[READ_RNG_RX1] = 1'b1;
      REG_RNG_TX2: host_apb_setup_read[READ_RNG_TX2] = 1'b1;
      REG_RNG_RX3: host_apb_setup_read[READ_RNG_RX3] = 1'b1;
      REG_RNG_HI: host_apb_setup_read[READ_RNG_HI] = 1'b1;
      REG_FIFO_STATUS: host_apb_setup_read[READ_FIFO_STATUS] = 1'b1;
      REG_FIFO_DATA0: host_apb_setup_read[READ_FIFO_DATA0] = 1'b1;
      REG_FIFO_DATA1: host_apb_setup_read[READ_FIFO_DATA1] = 1'b1;
      REG_FIFO_DATA2: host_apb_setup_read[READ_FIFO_DATA2] = 1'b1;
      REG_FIFO_DATA3: host_apb_setup_read[READ_FIFO_DATA3] = 1'b1;
      REG_RX_PEAK: host_apb_setup_read[READ_RX_PEAK] = 1'b1;
      REG_RX_CFO: host_apb_setup_read[READ_RX_CFO] = 1'b1;
      default: begin
        host_apb_setup_read[READ_CODE+:CODE_WORDS] = {
          {(CODE_WORDS - 1) {1'b0}}, host_apb_setup_code_hit
        } << host_apb_setup_word[CODE_INDEX_W-1:0];
      end
    endcase
  end

  // read images
  assign host_apb_read_image[READ_ID*APB_DATA_W+:APB_DATA_W] = SFU_ID_VALUE;
  assign host_apb_read_image[READ_CONFIG_INFO*APB_DATA_W+:APB_DATA_W] = host_val_config_info;
  assign host_apb_read_image[READ_CTRL*APB_DATA_W+:APB_DATA_W] = host_val_ctrl;
  assign host_apb_read_image[READ_STATUS*APB_DATA_W+:APB_DATA_W] = host_val_status;
  assign host_apb_read_image[READ_IRQ_STATUS*APB_DATA_W+:APB_DATA_W] = host_val_irq_status;
  assign host_apb_read_image[READ_IRQ_ENABLE*APB_DATA_W+:APB_DATA_W] = host_val_irq_enable;
  assign host_apb_read_image[READ_FE_CFG*APB_DATA_W+:APB_DATA_W] = host_val_fe_cfg;
  assign host_apb_read_image[READ_ACQ_CFG0*APB_DATA_W+:APB_DATA_W] = host_val_acq_cfg0;
  assign host_apb_read_image[READ_ACQ_CFG1*APB_DATA_W+:APB_DATA_W] = host_val_acq_cfg1;
  assign host_apb_read_image[READ_ACQ_CFG2*APB_DATA_W+:APB_DATA_W] = host_val_acq_cfg2;
  assign host_apb_read_image[READ_FPD_CFG*APB_DATA_W+:APB_DATA_W] = host_val_fpd_cfg;
  assign host_apb_read_image[READ_ANT_DELAY*APB_DATA_W+:APB_DATA_W] = host_val_ant_delay;
  assign host_apb_read_image[READ_TX_CFG*APB_DATA_W+:APB_DATA_W] = host_val_tx_cfg;
  assign host_apb_read_image[READ_RX_TAG*APB_DATA_W+:APB_DATA_W] = host_val_rx_tag;
  assign host_apb_read_image[READ_TIME_LOAD_LO*APB_DATA_W+:APB_DATA_W] = host_val_time_load_lo;
  assign host_apb_read_image[READ_TIME_LOAD_HI*APB_DATA_W+:APB_DATA_W] = host_val_time_load_hi;
  assign host_apb_read_image[READ_TIME_SNAP_LO*APB_DATA_W+:APB_DATA_W] = sys_time[APB_DATA_W-1:0];
  assign host_apb_read_image[READ_TIME_SNAP_HI*APB_DATA_W+:APB_DATA_W] = host_val_time_snap_hi;
  assign host_apb_read_image[READ_TX_TIME_LO*APB_DATA_W+:APB_DATA_W] = host_reg_tx_time_lo;
  assign host_apb_read_image[READ_TX_TIME_HI*APB_DATA_W+:APB_DATA_W] = host_val_tx_time_hi;
  assign host_apb_read_image[READ_TRK_ALPHA*APB_DATA_W+:APB_DATA_W] = host_val_trk_alpha;
  assign host_apb_read_image[READ_TRK_BETA*APB_DATA_W+:APB_DATA_W] = host_val_trk_beta;
  assign host_apb_read_image[READ_TRK_DT_LIMIT*APB_DATA_W+:APB_DATA_W] = cfg_trk_dt_limit;
  assign host_apb_read_image[READ_PRES_TIME_LO*APB_DATA_W+:APB_DATA_W] = host_reg_pres_time_lo;
  assign host_apb_read_image[READ_PRES_TIME_HI*APB_DATA_W+:APB_DATA_W] = host_val_pres_time_hi;
  assign host_apb_read_image[READ_RNG_CMD*APB_DATA_W+:APB_DATA_W] = host_val_rng_cmd;
  assign host_apb_read_image[READ_RNG_RX1*APB_DATA_W+:APB_DATA_W] = host_reg_rng_rx1;
  assign host_apb_read_image[READ_RNG_TX2*APB_DATA_W+:APB_DATA_W] = host_reg_rng_tx2;
  assign host_apb_read_image[READ_RNG_RX3*APB_DATA_W+:APB_DATA_W] = host_reg_rng_rx3;
  assign host_apb_read_image[READ_RNG_HI*APB_DATA_W+:APB_DATA_W] = host_val_rng_hi;
  assign host_apb_read_image[READ_FIFO_STATUS*APB_DATA_W+:APB_DATA_W] = host_val_fifo_status;
  assign host_apb_read_image[READ_FIFO_DATA0*APB_DATA_W+:APB_DATA_W] = host_fifo_head[0*APB_DATA_W+:APB_DATA_W];
  assign host_apb_read_image[READ_FIFO_DATA1*APB_DATA_W+:APB_DATA_W] = host_fifo_head[1*APB_DATA_W+:APB_DATA_W];
  assign host_apb_read_image[READ_FIFO_DATA2*APB_DATA_W+:APB_DATA_W] = host_fifo_head[2*APB_DATA_W+:APB_DATA_W];
  assign host_apb_read_image[READ_FIFO_DATA3*APB_DATA_W+:APB_DATA_W] = host_fifo_head[3*APB_DATA_W+:APB_DATA_W];
  assign host_apb_read_image[READ_RX_PEAK*APB_DATA_W+:APB_DATA_W] = host_val_rx_peak;
  assign host_apb_read_image[READ_RX_CFO*APB_DATA_W+:APB_DATA_W] = host_val_rx_cfo;
  assign host_apb_read_image[READ_CODE*APB_DATA_W+:CODE_WORDS*APB_DATA_W] = host_code;

  // read mux
  always @(*) begin : read_mux
    integer source;
    prdata = {APB_DATA_W{1'b0}};
    for (source = 0; source < READ_SOURCES; source = source + 1) begin
      prdata = prdata |
          ({APB_DATA_W{host_apb_read[source]}} & host_apb_read_image[source*APB_DATA_W+:APB_DATA_W]);
    end
  end

  // response
  assign host_code_guard = cfg_rx_enable | acq_busy | fft_busy | fpd_busy | host_rdo_active |
      fft_spectrum_busy | tsu_tx_pending | tsu_tx_active;

  // The busy flags of the other units come late, and some are not registered
  // at their source, so the guard meets only flags decoded in the setup phase.
  assign host_apb_error = host_apb_refused | (host_apb_guarded & host_code_guard);
  assign host_cmd_taken = host_cmd_valid & rng_cmd_ready;
  assign pready = (host_apb_write & host_apb_command_hit) ? host_cmd_taken : host_apb_live;
  assign pslverr = host_apb_access & pready & host_apb_error;
  assign host_apb_commit = host_apb_access & pready & ~host_apb_error;
  assign host_apb_commit_write = host_apb_commit & host_apb_write;
  assign host_apb_commit_read = host_apb_access & pready & ~host_apb_refused & ~host_apb_write;

  // Only code words and CODE_COMMIT are guarded, so every other register
  // takes a write enable without the busy flags, which arrive late.
  assign host_apb_update = host_apb_access & pready & ~host_apb_refused & host_apb_write;

  // register images
  assign host_val_config_info = {INFO_FIFO_DEPTH, INFO_ACC_WIDTH, INFO_CTRL_COUNT, INFO_LOG2N};
  assign host_val_ctrl = {30'd0, host_reg_ctrl};
  assign host_val_status = {
    20'd0,
    host_code_guard,
    trk_busy,
    tsu_tx_active,
    tsu_tx_pending,
    host_rdo_active,
    fpd_busy,
    fft_spectrum_busy,
    fft_busy,
    acq_busy,
    acq_state
  };
  assign host_val_irq_status = {{(32 - IRQ_W) {1'b0}}, host_reg_irq_status};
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
  assign host_val_time_snap_hi = {24'd0, host_reg_time_snap_hi};
  assign host_val_tx_time_hi = {24'd0, host_reg_tx_time_hi};
  assign host_val_trk_alpha = {16'd0, cfg_trk_alpha};
  assign host_val_trk_beta = {16'd0, cfg_trk_beta};
  assign host_val_pres_time_hi = {24'd0, host_reg_pres_time_hi};
  assign host_val_rng_cmd = {host_reg_rng_tags, 5'd0, host_reg_rng_ctrl};
  assign host_val_rng_hi = {8'd0, host_reg_rng_hi};
  assign host_val_fifo_status = {
    15'd0, host_fifo_overflow, 6'd0, host_fifo_full, host_fifo_empty, host_fifo_level
  };
  assign host_val_rx_peak = {
    {(APB_DATA_W - RX_PEAK_INDEX_LSB - $clog2(FFT_N)) {1'b0}}, fpd_peak_index, fpd_peak_mag
  };
  assign host_val_rx_cfo = {{(32 - NCO_W) {fe_nco_word[NCO_W-1]}}, fe_nco_word};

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

  // one-cycle requests in the cycle after the access completes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rx_reset <= 1'b0;
      host_tx_abort <= 1'b0;
      host_fifo_flush <= 1'b0;
      host_trk_clear <= {CTRL_COUNT{1'b0}};
      host_code_commit <= 1'b0;
      host_tb_load <= 1'b0;
      host_rx_tag_load <= 1'b0;
      host_tx_req <= 1'b0;
      host_tx_symbols <= {SYM_COUNT_W{1'b0}};
      host_tx_tag <= {TAG_W{1'b0}};
      host_reg_time_snap_hi <= {TIME_HI_W{1'b0}};
    end else begin
      host_rx_reset <= host_apb_update & host_apb_hit_soft_reset & host_apb_wdata[SRST_RX_BIT];
      host_tx_abort <= host_apb_update & host_apb_hit_soft_reset & host_apb_wdata[SRST_TX_ABORT_BIT];
      host_fifo_flush <= host_apb_update & host_apb_hit_soft_reset &
          host_apb_wdata[SRST_FIFO_FLUSH_BIT];
      host_trk_clear <= {CTRL_COUNT{host_apb_update & host_apb_hit_soft_reset}} &
          host_apb_wdata[SRST_TRK_CLEAR_LSB+:CTRL_COUNT];
      host_code_commit <= host_apb_commit_write & host_apb_hit_code_commit;
      host_tb_load <= host_apb_update & host_apb_hit_time_load;
      host_rx_tag_load <= host_apb_update & host_apb_hit_rx_tag;
      host_tx_req <= host_apb_update & host_apb_hit_tx_req;
      if (host_apb_update && host_apb_hit_tx_req) begin
        host_tx_symbols <= host_apb_wdata[TX_REQ_SYMBOLS_LSB+:TX_REQ_SYMBOLS_W];
        host_tx_tag <= host_apb_wdata[TX_REQ_TAG_LSB+:TX_REQ_TAG_W];
      end
      if (host_apb_commit_read && host_apb_hit_time_snap_lo) begin
        host_reg_time_snap_hi <= sys_time[TIME_W-1:APB_DATA_W];
      end
    end
  end

  // Commands load from the setup phase on, with their own decode of the bus.
  // A command write whose setup phase fell in reset loads in its first
  // access cycle instead.
  assign host_apb_setup_command = (host_apb_setup_word == REG_RNG_HI[APB_ADDR_W-1:2]) |
      (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]);
  assign host_cmd_load = psel & pwrite & host_apb_setup_command & ~host_cmd_valid;
  assign host_cmd_mask_live = {{8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign host_cmd_hi_merged = (host_val_rng_hi[RNG_HI_W-1:0] & ~host_cmd_mask_live) |
      (pwdata[RNG_HI_W-1:0] & host_cmd_mask_live);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cmd_valid <= 1'b0;
      host_cmd_type <= CMD_RANGE;
      host_cmd_ctrl <= {CTRL_ID_W{1'b0}};
      host_cmd_mask <= {CTRL_COUNT{1'b0}};
      host_cmd_poll_tag <= {TAG_W{1'b0}};
      host_cmd_reply_tag <= {TAG_W{1'b0}};
      host_cmd_final_tag <= {TAG_W{1'b0}};
      host_cmd_rx1 <= {TIME_W{1'b0}};
      host_cmd_tx2 <= {TIME_W{1'b0}};
      host_cmd_rx3 <= {TIME_W{1'b0}};
      host_cmd_tp <= {TIME_W{1'b0}};
    end else if (host_cmd_load) begin
      host_cmd_valid <= 1'b1;
      host_cmd_type <= (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]) ? CMD_PREDICT :
          CMD_RANGE;
      host_cmd_ctrl <= host_reg_rng_ctrl;
      host_cmd_mask <= pwdata[PREDICT_REQ_MASK_LSB+:CTRL_COUNT];
      host_cmd_poll_tag <= host_val_rng_cmd[RNG_CMD_POLL_TAG_LSB+:RNG_CMD_POLL_TAG_W];
      host_cmd_reply_tag <= host_val_rng_cmd[RNG_CMD_REPLY_TAG_LSB+:RNG_CMD_REPLY_TAG_W];
      host_cmd_final_tag <= host_val_rng_cmd[RNG_CMD_FINAL_TAG_LSB+:RNG_CMD_FINAL_TAG_W];
      host_cmd_rx1 <= {host_cmd_hi_merged[RNG_HI_RX1_LSB+:RNG_HI_RX1_W], host_reg_rng_rx1};
      host_cmd_tx2 <= {host_cmd_hi_merged[RNG_HI_TX2_LSB+:RNG_HI_TX2_W], host_reg_rng_tx2};
      host_cmd_rx3 <= {host_cmd_hi_merged[RNG_HI_RX3_LSB+:RNG_HI_RX3_W], host_reg_rng_rx3};
      host_cmd_tp <= host_reg_tp;
    end else if (host_cmd_taken) begin
      host_cmd_valid <= 1'b0;
    end
  end

  // interrupts
  assign host_irq_set = {
    host_reg_spectrum_busy & ~fft_spectrum_busy,
    host_rdo_truncated,
    host_fifo_drop,
    host_fifo_accept_error,
    host_fifo_accept_trk,
    host_fifo_accept_tx,
    host_fifo_accept_rx
  };
  assign host_irq_clear = {IRQ_W{host_apb_update & host_apb_hit_irq_status}} &
      host_apb_wdata[IRQ_W-1:0] & host_apb_mask[IRQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reg_irq_status <= {IRQ_W{1'b0}};
      host_reg_spectrum_busy <= 1'b0;
    end else begin
      host_reg_irq_status <= (host_reg_irq_status & ~host_irq_clear) | host_irq_set;
      host_reg_spectrum_busy <= fft_spectrum_busy;
    end
  end

  assign irq = |(host_reg_irq_status & host_reg_irq_enable);

  // FIFO window
  // a FIFO_DATA3 read never waits or fails, so the pop skips the error decode
  assign host_fifo_pop = host_apb_access & ~host_apb_write & host_apb_live & host_apb_hit_fifo_data3;
  assign host_fifo_overflow_clear = host_apb_update & host_apb_hit_fifo_status &
      host_apb_wdata[FIFO_STATUS_OVERFLOW_BIT] & host_apb_strobe[FIFO_STATUS_OVERFLOW_BIT/8];

endmodule
