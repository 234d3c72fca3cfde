// Acquisition constants, widths and frame states

// frame state on acq_state
localparam ACQ_ST_IDLE = 3'd0;
localparam ACQ_ST_SEARCH = 3'd1;
localparam ACQ_ST_ESTIMATE = 3'd2;
localparam ACQ_ST_ACCUM = 3'd3;
localparam ACQ_ST_ENGINE = 3'd4;

// correlator
localparam ACQ_CYC_W = LOG2N - 1;
localparam ACQ_PHASE_W = LOG2N - 2;
localparam ACQ_FOLD_TAPS = FFT_N / 8;
localparam ACQ_TREE_LEVELS = LOG2N - 3;
localparam ACQ_CHIP_W = SAMPLE_W + 2;
localparam ACQ_TERM_W = ACQ_CHIP_W + 1;
localparam ACQ_HALF_W = ACQ_TERM_W + ACQ_TREE_LEVELS;
localparam ACQ_CORR_W = ACQ_HALF_W + 1;
localparam ACQ_MAG_W = ACQ_CORR_W + 1;

// detection
localparam ACQ_SYM_CFG_W = 4;
localparam ACQ_FACTOR_FRAC = 4;
localparam ACQ_THR_W = ACQ_MAG_W + 4;
localparam ACQ_DET_DEFAULT = 3;

// carrier estimate and marker test
localparam ACQ_PROD_IN_W = 15;
localparam ACQ_PROD_W = 2 * ACQ_PROD_IN_W + 1;
localparam ACQ_POWER_SHIFT = 8;
localparam ACQ_CFO_SHIFT = 4;
localparam ACQ_CFO_DEFAULT = 8;
localparam ACQ_ANGLE_W = 20;
localparam ACQ_CORDIC_W = 32;
localparam ACQ_CORDIC_STEPS = ACQ_ANGLE_W;
localparam ACQ_STEP_W = 20;
localparam ACQ_LOOP_SHIFT = 2;

// slip prediction, residual in 2^-24 samples
localparam ACQ_DRIFT_FRAC = 24;
localparam ACQ_DRIFT_W = ACQ_DRIFT_FRAC + 2;
localparam ACQ_DRIFT_SHIFT = 20 - LOG2N;
localparam ACQ_SLIP_W = 8;

// delay buffer, words of eight samples
localparam ACQ_WORD_SAMPLES = 8;
localparam ACQ_DLY_DEPTH = FFT_N / 4;
localparam ACQ_DLY_AW = LOG2N - 2;
localparam ACQ_DLY_CW = LOG2N + 1;
localparam ACQ_DLY_TURN_W = 2;
localparam ACQ_QUEUE_DEPTH = 20;
localparam ACQ_QUEUE_CW = 5;
localparam ACQ_QUEUE_REFILL = 10;
localparam ACQ_DEC_SAMPLES = 64;
localparam ACQ_MARGIN_SAMPLES = 48;

// frame timing in cycles and symbols
localparam ACQ_NCO_SETTLE = 16;
localparam ACQ_ACC_DRAIN = 6;
localparam ACQ_TIMEOUT_SYMBOLS = 1024;
localparam ACQ_ACC_MAX = 1024;
