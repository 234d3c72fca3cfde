// Angle unit and calibration constants, included after sfu_aoa.vh

// CORDIC
// The half turn leaves |x| and |y| at most 2^15, so the vector is at most
// 2^15 * sqrt(2) long. Fourteen stages lengthen it by less than 1.647 and
// their floor shifts add less than one per stage, which keeps x and y below
// 76,400 and inside 18 bits signed.
localparam AOA_CORDIC_W = AOA_NORM_W + 2;
localparam AOA_CORDIC_LATENCY = AOA_CORDIC_STEPS + 1;
localparam AOA_HALF_TURN = 16'h8000;

// search: q * E and the thresholds
localparam AOA_FACTOR_PRODUCT_W = AOA_E_W + FACTOR_W;
localparam AOA_FACTOR_LOW_W = 20;
localparam AOA_NOISE_THRESHOLD_W = AOA_FACTOR_PRODUCT_W - 4;
localparam AOA_PEAK_SHIFT = 8;

// normalization shifts and bit lengths
localparam AOA_SHIFT_W = 5;
localparam AOA_BITLEN_W = 6;
localparam AOA_ENERGY_KEEP = 16;
localparam AOA_PHASE_KEEP = 15;

// quality figures in sfu_div
// A coherence exponent of 20 or more saturates whenever the numerator is
// nonzero, because x^2 + y^2 is then at least 2^28 and e_A * e_B below 2^32.
// Below that the numerator x^2 + y^2 << exponent fits 51 bits, and a ratio
// numerator e_B << 30 fits 46.
localparam AOA_DIV_NUM_W = 51;
localparam AOA_DIV_DEN_W = 2 * AOA_NORM_W;
localparam AOA_DIV_TRIPLE_W = AOA_DIV_DEN_W + 2;
localparam AOA_SQUARE_W = 2 * AOA_NORM_W;
localparam AOA_EXPONENT_W = 8;
localparam AOA_COHERENCE_SAT_EXP = 20;
localparam AOA_RATIO_BIAS = 8;
localparam AOA_COHERENCE_BIAS = 15;
localparam AOA_QUALITY_MAX = 16'hFFFF;

// table interpolation
localparam AOA_TABLE_INDEX_W = 6;
localparam AOA_INTERP_W = AOA_ANGLE_W + 1 + AOA_TABLE_FRAC_W;

// calibration
localparam AOA_CAL_BITLEN_W = 5;

// cycles from aoa_xprod_done to aoa_result_push, with both the product
// unit's done and acquisition's end in
localparam AOA_ANGLE_LATENCY_MAX = 150;
