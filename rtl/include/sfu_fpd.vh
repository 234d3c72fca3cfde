// First-path detector constants

// magnitude max + min/2 of two 24-bit components
localparam MAG_W = CIR_W + 1;
localparam MAG_LOW_W = 12;
localparam LANES = BANKS;
localparam LANE_W = 4;
localparam GROUPS = FFT_N / LANES;

// noise window, the last quarter of the CIR
localparam NOISE_FIRST_GROUP = 3 * GROUPS / 4;
localparam NOISE_SHIFT = LOG2N - 2;
localparam NOISE_SUM_W = MAG_W + NOISE_SHIFT;
localparam NOISE_LO_W = 16;
localparam NOISE_HI_W = NOISE_SUM_W - NOISE_LO_W;
localparam NOISE_CARRY_W = LANE_W + 1;
localparam SUM_LOW_W = NOISE_LO_W + LANE_W;
localparam SUM_HIGH_W = MAG_W - NOISE_LO_W + LANE_W;

// threshold, factor in Q4.4 and fraction in Q0.8
localparam THRESH_W = MAG_W + 4;
localparam FACTOR_HALF_W = FACTOR_W / 2;
localparam FACTOR_SLICES = 4;
localparam FACTOR_SLICE_W = FACTOR_W / FACTOR_SLICES;
localparam LEVEL_LOW_W = 13;
localparam LEVEL_HIGH_W = MAG_W - LEVEL_LOW_W;
localparam LEVEL_SLICE_LOW_W = LEVEL_LOW_W + FACTOR_SLICE_W;
localparam LEVEL_SLICE_HIGH_W = LEVEL_HIGH_W + FACTOR_SLICE_W;
localparam LEVEL_NIBBLE_LOW_W = LEVEL_LOW_W + FACTOR_HALF_W;
localparam LEVEL_NIBBLE_HIGH_W = LEVEL_HIGH_W + FACTOR_HALF_W;
localparam LEVEL_BYTE_LOW_W = LEVEL_LOW_W + FACTOR_W;
localparam LEVEL_BYTE_HIGH_W = LEVEL_HIGH_W + FACTOR_W;

// peak magnitude on the port keeps the top PEAK_W bits
localparam PEAK_SHIFT = MAG_W - PEAK_W;

// default search-back window, N/8 samples
localparam SEARCH_BACK_DEFAULT = FFT_N / 8;

// pipeline depths in cycles
localparam MAG_LAT = 4;
localparam META_LAT = CIR_RD_LAT + MAG_LAT;
localparam TREE_LAT = LANE_W;
localparam STATS_DRAIN = META_LAT + TREE_LAT + 3;
localparam THRESH_CYCLES = 5;
localparam SEARCH_DRAIN = META_LAT + 2;
localparam DRAIN_W = 5;
localparam READS_W = GROUP_W + 2;

// states
localparam FPD_STATE_W = 3;
localparam FPD_IDLE = 3'd0;
localparam FPD_STATS = 3'd1;
localparam FPD_STATS_DRAIN = 3'd2;
localparam FPD_THRESH = 3'd3;
localparam FPD_SEARCH = 3'd4;
localparam FPD_SEARCH_DRAIN = 3'd5;
localparam FPD_WINDOW = 3'd6;
localparam FPD_INTERP = 3'd7;

