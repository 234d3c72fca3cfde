// Host interface reset values and sizes, included after sfu_defs.vh and sfu_regs.vh

// APB strobes and protection
localparam APB_STRB_W = APB_DATA_W / 8;
localparam APB_PROT_W = 3;

// stored register fields
localparam CTRL_W = 2;
localparam RNG_HI_W = RNG_HI_RX1_W + RNG_HI_TX2_W + RNG_HI_RX3_W;
localparam INFO_FIELD_W = 8;

// register reset values
localparam FE_DC_SHIFT_RESET = 4'd10;
localparam FE_GAIN_RESET = 8'h40;
localparam DET_FACTOR_RESET = 8'h40;
localparam DET_SYMBOLS_RESET = 4'd3;
localparam CFO_SYMBOLS_RESET = 4'd8;
localparam DRIFT_RATIO_RESET = 16'd10082;
localparam ACC_SYMBOLS_RESET = 11'd64;
localparam MIN_ACC_RESET = 11'd1;
localparam MARKER_FRAC_RESET = 8'h80;
localparam NOISE_FACTOR_RESET = 8'h40;
localparam PEAK_FRAC_RESET = 8'h20;
localparam TURNAROUND_RESET = 16'd64;
localparam TRK_ALPHA_RESET = 16'h4000;
localparam TRK_BETA_RESET = 16'h0800;
localparam DT_LIMIT_RESET = 32'd50_000_000;

// code window
localparam CODE_WORDS = FFT_N / (CHIP_SAMPLES * CODE_CHIPS_PER_WORD);
localparam CODE_INDEX_W = $clog2(CODE_WORDS);

// APB word address
localparam APB_WORD_ADDR_W = APB_ADDR_W - 2;

// APB read sources, one select bit each: the registers, then the code words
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

// CIR readout
localparam GROUPS = FFT_N / BANKS;
localparam BEATS_PER_GROUP = BANKS / 2;
localparam BEAT_COUNT_W = 4;
localparam AXIS_DATA_W = 64;
localparam AXIS_USER_W = 2;
localparam AXIS_USER_HEADER_BIT = 0;
localparam AXIS_USER_TRUNC_BIT = 1;
