// First-path interpolation constants

// window of six samples, e-1 to e+4, three taps a cycle
localparam INTERP_TAPS = 6;
localparam INTERP_PARTS = 2 * INTERP_TAPS;
localparam INTERP_SLOTS = 3;

// normalization keeps 16 bits per component
localparam INTERP_IN_W = 24;
localparam INTERP_NORM_W = 16;
localparam INTERP_NORM_TOP = 22;
localparam INTERP_SHIFT_W = 5;

// FIR table in Q2.14, every row's absolute sum below 3
localparam INTERP_COEF_W = 16;
localparam INTERP_COEF_FRAC = 14;
localparam INTERP_PRODUCT_W = INTERP_NORM_W + INTERP_COEF_W;
localparam INTERP_TERM_W = INTERP_PRODUCT_W - INTERP_COEF_FRAC;
localparam INTERP_THIRD_W = INTERP_TERM_W + 2;
localparam INTERP_SUM_W = INTERP_THIRD_W + 1;
localparam INTERP_FINE_SHIFT = 2;
localparam INTERP_FINE_W = 16;

// squared magnitude on the fine grid
localparam INTERP_SQUARE_W = 2 * INTERP_FINE_W;
localparam INTERP_POWER_W = 31;
localparam INTERP_MAG_SHIFT = 7;
localparam INTERP_POWER_LOW_W = 16;
localparam INTERP_MAG_W = INTERP_POWER_W - INTERP_MAG_SHIFT;

// fine grid, point j at e-1 + j/8
localparam INTERP_POINTS = 32;
localparam INTERP_POINT_W = 5;
localparam INTERP_FIRST = 4;
localparam INTERP_EDGE_POINT = 8;
localparam INTERP_LAST = 30;
localparam INTERP_STEP_BITS = 3;

// parabola fraction in 1/64 sample, -4 to 4
localparam INTERP_NUM_W = INTERP_MAG_W + 1;
localparam INTERP_DEN_W = INTERP_MAG_W + 2;
localparam INTERP_REM_W = INTERP_DEN_W + 3;
localparam INTERP_QUOT_W = 3;
localparam INTERP_FRAC_W = INTERP_QUOT_W + 1;
localparam INTERP_SIDE_LOW_W = 12;
localparam INTERP_DEN_LOW_W = 13;
localparam INTERP_DIV_LOW_W = 15;

// pipeline, table and multiplier lanes then the shared squarer
localparam INTERP_MUL_LAT = 7;
localparam INTERP_LANE_LAT = 1 + INTERP_MUL_LAT + 1;
localparam INTERP_SQUARE_LAT = INTERP_MUL_LAT + 2;
localparam INTERP_LATENCY = 4 + 2 * INTERP_POINTS + INTERP_LANE_LAT + 1 + INTERP_SQUARE_LAT + 1 + 5 +
    2 * INTERP_QUOT_W + 1;
