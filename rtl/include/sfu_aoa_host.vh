// Angle-of-arrival host interface reset values and word selects, included
// after sfu_defs.vh, sfu_aoa.vh and sfu_aoa_regs.vh

// APB strobes and protection
localparam AOA_APB_STRB_W = AOA_APB_DATA_W / 8;
localparam AOA_APB_PROT_W = 3;
localparam AOA_WORD_ADDR_W = AOA_APB_ADDR_W - 2;

// register reset values not given in sfu_aoa.vh
localparam AOA_DC_SHIFT_RESET = 4'd10;
localparam AOA_DET_FACTOR_RESET = 8'h40;
localparam AOA_DET_SYMBOLS_RESET = 4'd3;
localparam AOA_CFO_SYMBOLS_RESET = 4'd8;
localparam AOA_DRIFT_RATIO_RESET = 16'd10082;
localparam AOA_MARKER_FRAC_RESET = 8'h80;

// code window
localparam AOA_CODE_W = 2 * FFT_N / CHIP_SAMPLES;
localparam AOA_CODE_WORDS = FFT_N / (CHIP_SAMPLES * AOA_CODE_CHIPS_PER_WORD);
localparam AOA_CODE_INDEX_W = $clog2(AOA_CODE_WORDS);

// one-hot word select, one bit per mapped word
localparam AOA_SEL_ID = 0;
localparam AOA_SEL_CONFIG_INFO = 1;
localparam AOA_SEL_CTRL = 2;
localparam AOA_SEL_SOFT_RESET = 3;
localparam AOA_SEL_STATUS = 4;
localparam AOA_SEL_IRQ_STATUS = 5;
localparam AOA_SEL_IRQ_ENABLE = 6;
localparam AOA_SEL_FE_CFG = 7;
localparam AOA_SEL_ACQ_CFG0 = 8;
localparam AOA_SEL_ACQ_CFG1 = 9;
localparam AOA_SEL_ANGLE_CFG = 10;
localparam AOA_SEL_SPAN = 11;
localparam AOA_SEL_OFFSET = 12;
localparam AOA_SEL_TAG = 13;
localparam AOA_SEL_CAL_CFG = 14;
localparam AOA_SEL_CAL_CTRL = 15;
localparam AOA_SEL_CAL_STATUS = 16;
localparam AOA_SEL_TIME_LOAD_LO = 17;
localparam AOA_SEL_TIME_LOAD_HI = 18;
localparam AOA_SEL_TIME_LOAD = 19;
localparam AOA_SEL_TIME_SNAP_LO = 20;
localparam AOA_SEL_TIME_SNAP_HI = 21;
localparam AOA_SEL_FIFO_STATUS = 22;
localparam AOA_SEL_FIFO_DATA = 23;
localparam AOA_SEL_FIFO_POP = AOA_SEL_FIFO_DATA + AOA_ENTRY_WORDS - 1;
localparam AOA_SEL_NAMED = AOA_SEL_FIFO_DATA + AOA_ENTRY_WORDS;
localparam AOA_SEL_TABLE = AOA_SEL_NAMED;
localparam AOA_SEL_CODE = AOA_SEL_TABLE + AOA_TABLE_ENTRIES;
localparam AOA_SELECTS = AOA_SEL_CODE + AOA_CODE_WORDS;
