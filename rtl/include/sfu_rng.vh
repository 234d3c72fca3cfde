// Ranging unit sizes

localparam RNG_SLOTS = 8;
localparam RNG_SLOT_W = 3;
localparam RNG_CMD_SPACING = 10;
localparam RNG_CMD_GAP_W = 4;
localparam [RNG_CMD_GAP_W-1:0] RNG_CMD_GAP = RNG_CMD_SPACING - 1;
localparam [RNG_CMD_GAP_W-1:0] RNG_CMD_GAP_LAST = 1;
localparam RNG_SUM_W = INTERVAL_W + 2;
localparam RNG_SPREAD_W = INTERVAL_W + 3;
localparam RNG_LOG2N = (FFT_N >= 4096) ? 12 : (FFT_N >= 2048) ? 11 : (FFT_N >= 1024) ? 10 :
    (FFT_N >= 512) ? 9 : (FFT_N >= 256) ? 8 : (FFT_N >= 128) ? 7 : (FFT_N >= 64) ? 6 : 5;
localparam RNG_PRODUCT_DIGIT_W = 8;
localparam RNG_INTERVAL_COPIES = 3;
localparam RNG_DRIFT_SHIFT = RNG_LOG2N + 5;
localparam RNG_DRIFT_W = DRIFT2_W + RNG_DRIFT_SHIFT;
localparam RNG_DRIFT_COPIES = 3;
localparam RNG_NUM_W = RNG_DRIFT_W + 37;
localparam RNG_DIVIDEND_W = RNG_NUM_W + TOF_FRAC_W;
localparam RNG_QUOT_W = TOF_W - 1;
localparam RNG_TOF_MAX = (1 << (TOF_W - 1)) - 1;
localparam RNG_TOF_MIN = 1 << (TOF_W - 1);

// Divisions start at least RNG_CMD_SPACING cycles apart, so a pool of
// RNG_DIVIDERS covers the latency of one sfu_div.
localparam RNG_DIV_LATENCY = 2 * (RNG_QUOT_W / 2 + 1) + 4;
localparam RNG_DIVIDERS = (RNG_DIV_LATENCY + RNG_CMD_SPACING - 1) / RNG_CMD_SPACING;
