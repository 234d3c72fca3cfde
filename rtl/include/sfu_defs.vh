// Block-wide widths, formats and result codes

// time
localparam TIME_W = 40;
localparam TIME_FRAC_W = 6;
localparam TIME_CYCLE_STEP = 128;
localparam TIME_LANE_BIT = 6;
localparam TIME_CYCLE_LSB = 7;
localparam TIME_CYCLE_W = TIME_W - TIME_CYCLE_LSB;

// samples
localparam ADC_W = 8;
localparam SAMPLE_W = 10;
localparam CIR_W = 24;
localparam CIR_OUT_W = 16;
localparam BANKS = 16;
localparam BANK_SEL_W = 4;
localparam CHIP_SAMPLES = 4;
localparam CHIP_CODE_W = 2;

// chip encoding in the code RAM
localparam CHIP_ZERO = 2'b00;
localparam CHIP_PLUS = 2'b01;
localparam CHIP_MINUS = 2'b11;

// symbol counts and tags
localparam SYM_COUNT_W = 11;
localparam TAG_W = 8;
localparam TAG_INDEX_W = 4;
localparam TS_BUFFER_DEPTH = 16;
localparam CTRL_ID_W = 3;
localparam DRIFT2_W = 16;
localparam SLIP_SUM_W = 16;
localparam FINE_DELAY_W = 6;

// host-set fields
localparam FACTOR_W = 8;
localparam ANT_DELAY_W = 16;
localparam TURNAROUND_W = 16;
localparam GAIN_W = 8;
localparam DC_SHIFT_W = 4;
localparam DRIFT_RATIO_W = 16;
localparam TRK_GAIN_W = 16;
localparam DT_LIMIT_W = 32;

// ranging and tracking formats
localparam INTERVAL_W = 32;
localparam TOF_W = 24;
localparam TOF_FRAC_W = 8;
localparam RANGE_W = 32;
localparam RATE_W = 32;
localparam RATE_FRAC_W = 40;
localparam RATE_GAIN_DT_MIN = 65536;

// result entry
localparam ENTRY_W = 128;
localparam RES_TYPE_W = 4;
localparam RES_STATUS_W = 4;

localparam RES_TYPE_RX = 4'd1;
localparam RES_TYPE_TX = 4'd2;
localparam RES_TYPE_RANGE = 4'd3;
localparam RES_TYPE_PREDICT = 4'd4;

localparam ST_OK = 4'd0;
localparam ST_RX_LOST_LOCK = 4'd1;
localparam ST_RX_MARKER_TIMEOUT = 4'd2;
localparam ST_RX_SHORT_PREAMBLE = 4'd3;
localparam ST_RX_ABORTED = 4'd4;
localparam ST_RX_NO_PATH = 4'd5;
localparam ST_TX_LATE = 4'd6;
localparam ST_TX_BUSY = 4'd7;
localparam ST_TX_ABORTED = 4'd8;
localparam ST_RNG_STALE_TAG = 4'd9;
localparam ST_RNG_INTERVAL = 4'd10;
localparam ST_RNG_DENOM = 4'd11;
localparam ST_TRK_NO_STATE = 4'd12;

// command stream to the ranging unit
localparam CMD_RANGE = 1'b0;
localparam CMD_PREDICT = 1'b1;

// result entry fields
localparam ENTRY_TYPE_LSB = 0;
localparam ENTRY_STATUS_LSB = 4;
localparam ENTRY_TAG_LSB = 8;
localparam ENTRY_CTRL_LSB = 16;
localparam ENTRY_ACC_SAT_BIT = 19;
localparam ENTRY_TIME_LSB = 32;
localparam ENTRY_VALUE24_LSB = 72;
localparam ENTRY_VALUE32_LSB = 96;

// carrier derotator
localparam NCO_W = 28;

// fixed latencies between units, in cycles
localparam ACC_RD_LAT = 1;
localparam CIR_RD_LAT = 2;
localparam TS_LOOKUP_LAT = 1;
localparam ACQ_STATE_W = 3;
localparam CIR_SCALE_W = 5;
localparam PEAK_W = 16;
