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

// CIR readout
localparam GROUPS = FFT_N / BANKS;
localparam BEATS_PER_GROUP = BANKS / 2;
localparam BEAT_COUNT_W = 4;
localparam AXIS_DATA_W = 64;
localparam AXIS_USER_W = 2;
localparam AXIS_USER_HEADER_BIT = 0;
localparam AXIS_USER_TRUNC_BIT = 1;
