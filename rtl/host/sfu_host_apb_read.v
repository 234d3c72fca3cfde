// Read path of the APB register file.
// The setup phase registered a one-hot read select, with one bit per readable
// register and one per code word, so prdata is a flat AND-OR of those bits
// with the register images. No address, counter, adder or compare lies
// between a register and prdata, because the output port leaves only part of
// the cycle. The configuration registers send their images as they are read.

module sfu_host_apb_read #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20,
    parameter FIFO_DEPTH = 16
) (
    host_apb_read,
    prdata,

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
    host_code_guard,

    host_fifo_head,
    host_fifo_level,
    host_fifo_empty,
    host_fifo_full,
    host_fifo_overflow,

    host_reg_irq_status,
    host_reg_time_snap_hi,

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
    host_reg_tx_time_lo,
    cfg_trk_dt_limit,
    host_reg_pres_time_lo,
    host_reg_rng_rx1,
    host_reg_rng_tx2,
    host_reg_rng_rx3,
    host_code
);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_regs.vh"
  `include "sfu_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire [READ_SOURCES-1:0] host_apb_read;
  output reg [APB_DATA_W-1:0] prdata;

  // status
  // The time snapshot reads the low word here, and the high word from its
  // own register, which the first read loads.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] sys_time;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input wire host_code_guard;

  // result FIFO
  input wire [ENTRY_W-1:0] host_fifo_head;
  input wire [FIFO_STATUS_LEVEL_W-1:0] host_fifo_level;
  input wire host_fifo_empty;
  input wire host_fifo_full;
  input wire host_fifo_overflow;

  // interrupt status and time snapshot
  input wire [IRQ_W-1:0] host_reg_irq_status;
  input wire [TIME_HI_W-1:0] host_reg_time_snap_hi;

  // configuration register images and stored words
  input wire [APB_DATA_W-1:0] host_val_ctrl;
  input wire [APB_DATA_W-1:0] host_val_irq_enable;
  input wire [APB_DATA_W-1:0] host_val_fe_cfg;
  input wire [APB_DATA_W-1:0] host_val_acq_cfg0;
  input wire [APB_DATA_W-1:0] host_val_acq_cfg1;
  input wire [APB_DATA_W-1:0] host_val_acq_cfg2;
  input wire [APB_DATA_W-1:0] host_val_fpd_cfg;
  input wire [APB_DATA_W-1:0] host_val_ant_delay;
  input wire [APB_DATA_W-1:0] host_val_tx_cfg;
  input wire [APB_DATA_W-1:0] host_val_rx_tag;
  input wire [APB_DATA_W-1:0] host_val_time_load_lo;
  input wire [APB_DATA_W-1:0] host_val_time_load_hi;
  input wire [APB_DATA_W-1:0] host_val_tx_time_hi;
  input wire [APB_DATA_W-1:0] host_val_trk_alpha;
  input wire [APB_DATA_W-1:0] host_val_trk_beta;
  input wire [APB_DATA_W-1:0] host_val_pres_time_hi;
  input wire [APB_DATA_W-1:0] host_val_rng_cmd;
  input wire [APB_DATA_W-1:0] host_val_rng_hi;
  input wire [APB_DATA_W-1:0] host_reg_tx_time_lo;
  input wire [DT_LIMIT_W-1:0] cfg_trk_dt_limit;
  input wire [APB_DATA_W-1:0] host_reg_pres_time_lo;
  input wire [APB_DATA_W-1:0] host_reg_rng_rx1;
  input wire [APB_DATA_W-1:0] host_reg_rng_tx2;
  input wire [APB_DATA_W-1:0] host_reg_rng_rx3;
  input wire [CODE_W-1:0] host_code;

  localparam integer LOG2N_VALUE = LOG2N;
  localparam integer CTRL_COUNT_VALUE = CTRL_COUNT;
  localparam integer ACC_WIDTH_VALUE = ACC_WIDTH;
  localparam integer FIFO_DEPTH_VALUE = FIFO_DEPTH;
  localparam [INFO_FIELD_W-1:0] INFO_LOG2N = LOG2N_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_CTRL_COUNT = CTRL_COUNT_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_ACC_WIDTH = ACC_WIDTH_VALUE[INFO_FIELD_W-1:0];
  localparam [INFO_FIELD_W-1:0] INFO_FIFO_DEPTH = FIFO_DEPTH_VALUE[INFO_FIELD_W-1:0];

  wire [READ_SOURCES*APB_DATA_W-1:0] host_apb_read_image;
  wire [APB_DATA_W-1:0] host_val_config_info;
  wire [APB_DATA_W-1:0] host_val_status;
  wire [APB_DATA_W-1:0] host_val_irq_status;
  wire [APB_DATA_W-1:0] host_val_time_snap_hi;
  wire [APB_DATA_W-1:0] host_val_fifo_status;
  wire [APB_DATA_W-1:0] host_val_rx_peak;
  wire [APB_DATA_W-1:0] host_val_rx_cfo;

  // images of the status registers
  assign host_val_config_info = {INFO_FIFO_DEPTH, INFO_ACC_WIDTH, INFO_CTRL_COUNT, INFO_LOG2N};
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
  assign host_val_time_snap_hi = {24'd0, host_reg_time_snap_hi};
  assign host_val_fifo_status = {
    15'd0, host_fifo_overflow, 6'd0, host_fifo_full, host_fifo_empty, host_fifo_level
  };
  assign host_val_rx_peak = {
    {(APB_DATA_W - RX_PEAK_INDEX_LSB - $clog2(FFT_N)) {1'b0}}, fpd_peak_index, fpd_peak_mag
  };
  assign host_val_rx_cfo = {{(32 - NCO_W) {fe_nco_word[NCO_W-1]}}, fe_nco_word};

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

endmodule
