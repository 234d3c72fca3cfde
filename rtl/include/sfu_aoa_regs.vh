// Angle-of-arrival register offsets and fields, byte addresses on the APB bus

localparam AOA_APB_ADDR_W = 12;
localparam AOA_APB_DATA_W = 32;

localparam AOA_ID_VALUE = 32'h5346_4101;

localparam AOA_REG_ID = 12'h000;
localparam AOA_REG_CONFIG_INFO = 12'h004;
localparam AOA_REG_CTRL = 12'h008;
localparam AOA_REG_SOFT_RESET = 12'h00C;
localparam AOA_REG_STATUS = 12'h010;
localparam AOA_REG_IRQ_STATUS = 12'h014;
localparam AOA_REG_IRQ_ENABLE = 12'h018;

localparam AOA_REG_FE_CFG = 12'h020;
localparam AOA_REG_ACQ_CFG0 = 12'h024;
localparam AOA_REG_ACQ_CFG1 = 12'h028;
localparam AOA_REG_ANGLE_CFG = 12'h02C;
localparam AOA_REG_SPAN = 12'h030;
localparam AOA_REG_OFFSET = 12'h034;
localparam AOA_REG_TAG = 12'h038;

localparam AOA_REG_CAL_CFG = 12'h040;
localparam AOA_REG_CAL_CTRL = 12'h044;
localparam AOA_REG_CAL_STATUS = 12'h048;

localparam AOA_REG_TIME_LOAD_LO = 12'h050;
localparam AOA_REG_TIME_LOAD_HI = 12'h054;
localparam AOA_REG_TIME_LOAD = 12'h058;
localparam AOA_REG_TIME_SNAP_LO = 12'h05C;
localparam AOA_REG_TIME_SNAP_HI = 12'h060;

localparam AOA_REG_FIFO_STATUS = 12'h0C0;
localparam AOA_REG_FIFO_DATA0 = 12'h0D0;
localparam AOA_REG_FIFO_DATA9 = 12'h0F4;

localparam AOA_REG_TABLE_BASE = 12'h100;
localparam AOA_REG_CODE_BASE = 12'h400;

// CONFIG_INFO
localparam AOA_CONFIG_INFO_LOG2N_LSB = 0;
localparam AOA_CONFIG_INFO_LOG2N_W = 8;
localparam AOA_CONFIG_INFO_WINDOW_LSB = 8;
localparam AOA_CONFIG_INFO_WINDOW_W = 8;
localparam AOA_CONFIG_INFO_FIFO_DEPTH_LSB = 16;
localparam AOA_CONFIG_INFO_FIFO_DEPTH_W = 8;
localparam AOA_CONFIG_INFO_MULTIPLIERS_LSB = 24;
localparam AOA_CONFIG_INFO_MULTIPLIERS_W = 4;

// CTRL
localparam AOA_CTRL_RX_ENABLE_BIT = 0;

// SOFT_RESET
localparam AOA_SRST_RX_BIT = 0;
localparam AOA_SRST_FIFO_FLUSH_BIT = 1;

// STATUS
localparam AOA_STATUS_RX_STATE_LSB = 0;
localparam AOA_STATUS_RX_STATE_W = 3;
localparam AOA_STATUS_IN_FLIGHT_BIT = 3;
localparam AOA_STATUS_CODE_GUARD_BIT = 4;
localparam AOA_STATUS_CAL_STATE_LSB = 5;
localparam AOA_STATUS_CAL_STATE_W = 2;

// IRQ_STATUS and IRQ_ENABLE
localparam AOA_IRQ_RESULT_BIT = 0;
localparam AOA_IRQ_ERROR_BIT = 1;
localparam AOA_IRQ_DROP_BIT = 2;
localparam AOA_IRQ_CAL_DONE_BIT = 3;
localparam AOA_IRQ_W = 4;

// FE_CFG
localparam AOA_FE_CFG_DC_SHIFT_LSB = 0;
localparam AOA_FE_CFG_DC_SHIFT_W = 4;

// ACQ_CFG0
localparam AOA_ACQ_CFG0_DET_FACTOR_LSB = 0;
localparam AOA_ACQ_CFG0_DET_FACTOR_W = 8;
localparam AOA_ACQ_CFG0_DET_SYMBOLS_LSB = 8;
localparam AOA_ACQ_CFG0_DET_SYMBOLS_W = 4;
localparam AOA_ACQ_CFG0_CFO_SYMBOLS_LSB = 12;
localparam AOA_ACQ_CFG0_CFO_SYMBOLS_W = 4;
localparam AOA_ACQ_CFG0_DRIFT_RATIO_LSB = 16;
localparam AOA_ACQ_CFG0_DRIFT_RATIO_W = 16;

// ACQ_CFG1
localparam AOA_ACQ_CFG1_MARKER_FRAC_LSB = 0;
localparam AOA_ACQ_CFG1_MARKER_FRAC_W = 8;
localparam AOA_ACQ_CFG1_MIN_SYMBOLS_LSB = 16;
localparam AOA_ACQ_CFG1_MIN_SYMBOLS_W = 11;

// ANGLE_CFG
localparam AOA_ANGLE_CFG_NOISE_FACTOR_LSB = 0;
localparam AOA_ANGLE_CFG_NOISE_FACTOR_W = 8;
localparam AOA_ANGLE_CFG_PEAK_FRAC_LSB = 8;
localparam AOA_ANGLE_CFG_PEAK_FRAC_W = 8;

// SPAN
localparam AOA_SPAN_LO_LSB = 0;
localparam AOA_SPAN_LO_W = 16;
localparam AOA_SPAN_HI_LSB = 16;
localparam AOA_SPAN_HI_W = 16;

// OFFSET
localparam AOA_OFFSET_PHASE_LSB = 0;
localparam AOA_OFFSET_PHASE_W = 16;

// TAG
localparam AOA_TAG_VALUE_LSB = 0;
localparam AOA_TAG_VALUE_W = 8;

// CAL_CFG
localparam AOA_CAL_CFG_EXPECT_LSB = 0;
localparam AOA_CAL_CFG_EXPECT_W = 16;
localparam AOA_CAL_CFG_FRAMES_LSB = 16;
localparam AOA_CAL_CFG_FRAMES_W = 8;

// CAL_CTRL
localparam AOA_CAL_CTRL_START_BIT = 0;
localparam AOA_CAL_CTRL_ABORT_BIT = 1;

// CAL_STATUS
localparam AOA_CAL_STATUS_STATE_LSB = 0;
localparam AOA_CAL_STATUS_STATE_W = 2;
localparam AOA_CAL_STATUS_COUNT_LSB = 8;
localparam AOA_CAL_STATUS_COUNT_W = 9;

// upper time words, bits 39:32
localparam AOA_TIME_HI_LSB = 0;
localparam AOA_TIME_HI_W = 8;

// TIME_LOAD_LO
localparam AOA_TIME_LOAD_LO_LSB = 7;
localparam AOA_TIME_LOAD_LO_W = 25;

// FIFO_STATUS
localparam AOA_FIFO_STATUS_LEVEL_LSB = 0;
localparam AOA_FIFO_STATUS_LEVEL_W = 8;
localparam AOA_FIFO_STATUS_EMPTY_BIT = 8;
localparam AOA_FIFO_STATUS_FULL_BIT = 9;
localparam AOA_FIFO_STATUS_DROPS_LSB = 16;
localparam AOA_FIFO_STATUS_DROPS_W = 16;

// TABLE entries
localparam AOA_TABLE_VALUE_LSB = 0;
localparam AOA_TABLE_VALUE_W = 16;

// CODE words
localparam AOA_CODE_CHIPS_PER_WORD = 16;
