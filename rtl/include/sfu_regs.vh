// Register offsets and fields, byte addresses on the APB bus

localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

localparam SFU_ID_VALUE = 32'h5346_5501;

localparam REG_ID = 12'h000;
localparam REG_CONFIG_INFO = 12'h004;
localparam REG_CTRL = 12'h008;
localparam REG_SOFT_RESET = 12'h00C;
localparam REG_STATUS = 12'h010;
localparam REG_IRQ_STATUS = 12'h014;
localparam REG_IRQ_ENABLE = 12'h018;

localparam REG_FE_CFG = 12'h020;
localparam REG_ACQ_CFG0 = 12'h024;
localparam REG_ACQ_CFG1 = 12'h028;
localparam REG_ACQ_CFG2 = 12'h02C;
localparam REG_FPD_CFG = 12'h030;
localparam REG_ANT_DELAY = 12'h034;
localparam REG_TX_CFG = 12'h038;
localparam REG_RX_TAG = 12'h03C;
localparam REG_CODE_COMMIT = 12'h040;

localparam REG_TIME_LOAD_LO = 12'h050;
localparam REG_TIME_LOAD_HI = 12'h054;
localparam REG_TIME_LOAD = 12'h058;
localparam REG_TIME_SNAP_LO = 12'h05C;
localparam REG_TIME_SNAP_HI = 12'h060;

localparam REG_TX_TIME_LO = 12'h070;
localparam REG_TX_TIME_HI = 12'h074;
localparam REG_TX_REQ = 12'h078;

localparam REG_TRK_ALPHA = 12'h080;
localparam REG_TRK_BETA = 12'h084;
localparam REG_TRK_DT_LIMIT = 12'h088;
localparam REG_PRES_TIME_LO = 12'h08C;
localparam REG_PRES_TIME_HI = 12'h090;
localparam REG_PREDICT_REQ = 12'h094;

localparam REG_RNG_CMD = 12'h0A0;
localparam REG_RNG_RX1 = 12'h0A4;
localparam REG_RNG_TX2 = 12'h0A8;
localparam REG_RNG_RX3 = 12'h0AC;
localparam REG_RNG_HI = 12'h0B0;

localparam REG_FIFO_STATUS = 12'h0C0;
localparam REG_FIFO_DATA0 = 12'h0C4;
localparam REG_FIFO_DATA1 = 12'h0C8;
localparam REG_FIFO_DATA2 = 12'h0CC;
localparam REG_FIFO_DATA3 = 12'h0D0;

localparam REG_RX_PEAK = 12'h0E0;
localparam REG_RX_CFO = 12'h0E4;

localparam REG_CODE_BASE = 12'h400;

// CONFIG_INFO
localparam CONFIG_INFO_LOG2N_LSB = 0;
localparam CONFIG_INFO_LOG2N_W = 8;
localparam CONFIG_INFO_CTRL_COUNT_LSB = 8;
localparam CONFIG_INFO_CTRL_COUNT_W = 8;
localparam CONFIG_INFO_ACC_WIDTH_LSB = 16;
localparam CONFIG_INFO_ACC_WIDTH_W = 8;
localparam CONFIG_INFO_FIFO_DEPTH_LSB = 24;
localparam CONFIG_INFO_FIFO_DEPTH_W = 8;

// CTRL
localparam CTRL_RX_ENABLE_BIT = 0;
localparam CTRL_CIR_CAPTURE_BIT = 1;

// SOFT_RESET
localparam SRST_RX_BIT = 0;
localparam SRST_TX_ABORT_BIT = 1;
localparam SRST_FIFO_FLUSH_BIT = 2;
localparam SRST_TRK_CLEAR_LSB = 8;
localparam SRST_TRK_CLEAR_W = 8;

// STATUS
localparam STATUS_ACQ_STATE_LSB = 0;
localparam STATUS_ACQ_STATE_W = 3;
localparam STATUS_ACQ_BUSY_BIT = 3;
localparam STATUS_FFT_BUSY_BIT = 4;
localparam STATUS_SPECTRUM_BUSY_BIT = 5;
localparam STATUS_FPD_BUSY_BIT = 6;
localparam STATUS_READOUT_BUSY_BIT = 7;
localparam STATUS_TX_PENDING_BIT = 8;
localparam STATUS_TX_ACTIVE_BIT = 9;
localparam STATUS_TRK_BUSY_BIT = 10;
localparam STATUS_CODE_GUARD_BIT = 11;

// IRQ_STATUS and IRQ_ENABLE
localparam IRQ_RX_BIT = 0;
localparam IRQ_TX_BIT = 1;
localparam IRQ_TRK_BIT = 2;
localparam IRQ_ERROR_BIT = 3;
localparam IRQ_OVERFLOW_BIT = 4;
localparam IRQ_CIR_TRUNC_BIT = 5;
localparam IRQ_SPECTRUM_BIT = 6;
localparam IRQ_W = 7;

// FE_CFG
localparam FE_CFG_DC_SHIFT_LSB = 0;
localparam FE_CFG_DC_SHIFT_W = 4;
localparam FE_CFG_GAIN_LSB = 8;
localparam FE_CFG_GAIN_W = 8;

// ACQ_CFG0
localparam ACQ_CFG0_DET_FACTOR_LSB = 0;
localparam ACQ_CFG0_DET_FACTOR_W = 8;
localparam ACQ_CFG0_DET_SYMBOLS_LSB = 8;
localparam ACQ_CFG0_DET_SYMBOLS_W = 4;
localparam ACQ_CFG0_CFO_SYMBOLS_LSB = 12;
localparam ACQ_CFG0_CFO_SYMBOLS_W = 4;
localparam ACQ_CFG0_DRIFT_RATIO_LSB = 16;
localparam ACQ_CFG0_DRIFT_RATIO_W = 16;

// ACQ_CFG1
localparam ACQ_CFG1_ACC_SYMBOLS_LSB = 0;
localparam ACQ_CFG1_ACC_SYMBOLS_W = 11;
localparam ACQ_CFG1_MIN_ACC_LSB = 16;
localparam ACQ_CFG1_MIN_ACC_W = 11;

// ACQ_CFG2, the guard is log2 N bits wide
localparam ACQ_CFG2_MARKER_FRAC_LSB = 0;
localparam ACQ_CFG2_MARKER_FRAC_W = 8;
localparam ACQ_CFG2_GUARD_LSB = 16;

// FPD_CFG, the search-back window is log2 N bits wide
localparam FPD_CFG_NOISE_FACTOR_LSB = 0;
localparam FPD_CFG_NOISE_FACTOR_W = 8;
localparam FPD_CFG_PEAK_FRAC_LSB = 8;
localparam FPD_CFG_PEAK_FRAC_W = 8;
localparam FPD_CFG_SEARCH_BACK_LSB = 16;

// ANT_DELAY
localparam ANT_DELAY_RX_LSB = 0;
localparam ANT_DELAY_RX_W = 16;
localparam ANT_DELAY_TX_LSB = 16;
localparam ANT_DELAY_TX_W = 16;

// TX_CFG
localparam TX_CFG_TURNAROUND_LSB = 0;
localparam TX_CFG_TURNAROUND_W = 16;

// RX_TAG
localparam RX_TAG_TAG_LSB = 0;
localparam RX_TAG_TAG_W = 8;

// upper time words, bits 39:32
localparam TIME_HI_LSB = 0;
localparam TIME_HI_W = 8;

// TIME_LOAD_LO
localparam TIME_LOAD_LO_LSB = 7;
localparam TIME_LOAD_LO_W = 25;

// TX_REQ
localparam TX_REQ_SYMBOLS_LSB = 0;
localparam TX_REQ_SYMBOLS_W = 11;
localparam TX_REQ_TAG_LSB = 16;
localparam TX_REQ_TAG_W = 8;

// tracker gains and limit
localparam TRK_ALPHA_LSB = 0;
localparam TRK_ALPHA_W = 16;
localparam TRK_BETA_LSB = 0;
localparam TRK_BETA_W = 16;
localparam TRK_DT_LIMIT_LSB = 0;
localparam TRK_DT_LIMIT_W = 32;

// PREDICT_REQ
localparam PREDICT_REQ_MASK_LSB = 0;
localparam PREDICT_REQ_MASK_W = 8;

// RNG_CMD
localparam RNG_CMD_CTRL_LSB = 0;
localparam RNG_CMD_CTRL_W = 3;
localparam RNG_CMD_POLL_TAG_LSB = 8;
localparam RNG_CMD_POLL_TAG_W = 8;
localparam RNG_CMD_REPLY_TAG_LSB = 16;
localparam RNG_CMD_REPLY_TAG_W = 8;
localparam RNG_CMD_FINAL_TAG_LSB = 24;
localparam RNG_CMD_FINAL_TAG_W = 8;

// RNG_HI
localparam RNG_HI_RX1_LSB = 0;
localparam RNG_HI_RX1_W = 8;
localparam RNG_HI_TX2_LSB = 8;
localparam RNG_HI_TX2_W = 8;
localparam RNG_HI_RX3_LSB = 16;
localparam RNG_HI_RX3_W = 8;

// RX_PEAK
localparam RX_PEAK_MAG_LSB = 0;
localparam RX_PEAK_MAG_W = 16;
localparam RX_PEAK_INDEX_LSB = 16;
localparam RX_PEAK_INDEX_W = 12;

// FIFO_STATUS
localparam FIFO_STATUS_LEVEL_LSB = 0;
localparam FIFO_STATUS_LEVEL_W = 8;
localparam FIFO_STATUS_EMPTY_BIT = 8;
localparam FIFO_STATUS_FULL_BIT = 9;
localparam FIFO_STATUS_OVERFLOW_BIT = 16;

// CODE words
localparam CODE_CHIPS_PER_WORD = 16;
