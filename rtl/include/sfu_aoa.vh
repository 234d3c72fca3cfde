// Angle-of-arrival block constants, included after sfu_defs.vh and sfu_derived.vh

// window and noise taps
localparam AOA_NOISE_TAPS = 4;
localparam AOA_TAP_INDEX_W = 6;
localparam AOA_NOISE_LAG = WINDOW / 2 + FFT_N / 2;

// taps and product operands
localparam AOA_TAP_W = SAMPLE_W + LOG2N - 2;
localparam AOA_OPND_W = 16;
localparam AOA_OPND_SHIFT = AOA_TAP_W - AOA_OPND_W;
localparam AOA_TAP_PAIR_W = 2 * AOA_TAP_W;
localparam AOA_HOLD_W = WINDOW * AOA_TAP_PAIR_W;
localparam AOA_NOISE_HOLD_W = AOA_NOISE_TAPS * AOA_TAP_PAIR_W;

// sums over the preamble, saturating
localparam AOA_SUM_W = 38;
localparam AOA_E_W = AOA_SUM_W + 1;
localparam AOA_FLOOR_W = AOA_E_W;
localparam AOA_REPORT_W = 40;

// product schedule
// Each window tap takes three products for P and two for each E, and each
// noise tap two for each E. The multiplier count is the least that fits the
// products, the judgment delay and the pipeline in half a symbol, or in 400
// cycles where a symbol is longer, which keeps the result latency in budget.
localparam AOA_PRODUCTS = 7 * WINDOW + 4 * AOA_NOISE_TAPS;
localparam AOA_JUDGE_DELAY = 3 * WINDOW / 8 + 32;
localparam AOA_PROD_PIPE = 8;
localparam AOA_PROD_SPAN = (FFT_N / 2 < 400) ? FFT_N / 2 : 400;
localparam AOA_PROD_BUDGET = AOA_PROD_SPAN - AOA_JUDGE_DELAY - AOA_PROD_PIPE;
localparam AOA_MULTIPLIERS = (AOA_PRODUCTS + AOA_PROD_BUDGET - 1) / AOA_PROD_BUDGET;
localparam AOA_MUL_MAX = 4;

// phase, angle and table
localparam AOA_PHASE_W = 16;
localparam AOA_ANGLE_W = 16;
localparam AOA_TABLE_ENTRIES = 65;
localparam AOA_TABLE_W = AOA_TABLE_ENTRIES * AOA_ANGLE_W;
localparam AOA_TABLE_FRAC_W = 10;
localparam AOA_NORM_W = 16;
localparam AOA_CORDIC_STEPS = 14;
localparam AOA_QUALITY_W = 16;

// drift and slips
localparam AOA_DRIFT_W = 24;
localparam AOA_SLIP_START_W = 8;
localparam AOA_SLIP_NONE = 2'b00;
localparam AOA_SLIP_LATER = 2'b01;
localparam AOA_SLIP_EARLIER = 2'b11;

// calibration
localparam AOA_CAL_FRAMES_W = 8;
localparam AOA_CAL_COUNT_W = 9;
localparam AOA_CAL_SUM_W = AOA_NORM_W + AOA_CAL_COUNT_W;
localparam AOA_CAL_IDLE = 2'd0;
localparam AOA_CAL_RUNNING = 2'd1;
localparam AOA_CAL_DONE = 2'd2;
localparam AOA_CAL_ABORTED = 2'd3;

// acquisition state on aoa_acq_state
localparam AOA_ACQ_IDLE = 3'd0;
localparam AOA_ACQ_SEARCH = 3'd1;
localparam AOA_ACQ_ESTIMATE = 3'd2;
localparam AOA_ACQ_SUM = 3'd3;
localparam AOA_ACQ_RESULT = 3'd4;

// result status
localparam AOA_ST_OK = 4'd0;
localparam AOA_ST_NO_PATH = 4'd1;
localparam AOA_ST_FIRST_TAP = 4'd2;
localparam AOA_ST_OUTSIDE_SPAN = 4'd3;
localparam AOA_ST_SATURATED = 4'd4;
localparam AOA_ST_LOST_LOCK = 4'd5;
localparam AOA_ST_MARKER_TIMEOUT = 4'd6;
localparam AOA_ST_SHORT_PREAMBLE = 4'd7;
localparam AOA_ST_ABORTED = 4'd8;

// result entry, ten 32-bit words
localparam AOA_ENTRY_WORDS = 10;
localparam AOA_ENTRY_W = 32 * AOA_ENTRY_WORDS;
localparam AOA_ENTRY_STATUS_LSB = 0;
localparam AOA_ENTRY_TAG_LSB = 8;
localparam AOA_ENTRY_SYMBOLS_LSB = 16;
localparam AOA_ENTRY_ANGLE_LSB = 32;
localparam AOA_ENTRY_CAL_PHASE_LSB = 48;
localparam AOA_ENTRY_RAW_PHASE_LSB = 64;
localparam AOA_ENTRY_TAP_LSB = 80;
localparam AOA_ENTRY_PATH_TIME_HI_LSB = 88;
localparam AOA_ENTRY_PATH_TIME_LO_LSB = 96;
localparam AOA_ENTRY_COHERENCE_LSB = 128;
localparam AOA_ENTRY_RATIO_LSB = 144;
localparam AOA_ENTRY_ENERGY_LO_LSB = 160;
localparam AOA_ENTRY_FLOOR_LO_LSB = 192;
localparam AOA_ENTRY_ENERGY_HI_LSB = 224;
localparam AOA_ENTRY_FLOOR_HI_LSB = 232;
localparam AOA_ENTRY_SLIP_START_LSB = 240;
localparam AOA_ENTRY_BASE_TIME_LO_LSB = 256;
localparam AOA_ENTRY_BASE_TIME_HI_LSB = 288;
localparam AOA_ENTRY_DRIFT_LSB = 296;

// host-set fields and reset values
localparam AOA_MIN_SYMBOLS_RESET = 11'd1;
localparam AOA_NOISE_FACTOR_RESET = 8'h40;
localparam AOA_PEAK_FRAC_RESET = 8'h20;
localparam AOA_SPAN_LO_RESET = 16'h8000;
localparam AOA_SPAN_HI_RESET = 16'h7FFF;
localparam AOA_DROP_COUNT_W = 16;
