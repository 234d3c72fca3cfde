// Correlation engine constants

// butterflies and passes
localparam FFT_BFLY = 8;
localparam FFT_WINDOW_W = 4;
localparam FFT_PASS_W = 5;
localparam FFT_ROT_W = 2;

// twiddles in Q2.16, so that 1.0 and -j are exact
localparam FFT_TW_W = 18;
localparam FFT_TW_FRAC = 16;
localparam FFT_ROM_LOG2N = 10;
localparam FFT_ROM_AW = FFT_ROM_LOG2N - 2;
localparam FFT_ROM_VALUE_W = FFT_TW_FRAC + 1;

// complex multiplier, data operand split into a signed high and an unsigned low part
localparam FFT_MUL_SPLIT = 12;
localparam FFT_MUL_HIGH_W = CIR_W - FFT_MUL_SPLIT;
localparam FFT_PROD_W = CIR_W + 2;

// code spectrum table, components of C(k) * 2^(18 - log2 N)
localparam FFT_SPEC_W = 18;
localparam FFT_SPEC_SHIFT = 4;
localparam FFT_SPEC_BANKS = 4;
localparam FFT_SPEC_WORD_W = 2 * FFT_SPEC_W;

// data format, every input component below 2^FFT_IN_TOP
localparam FFT_WORD_W = 2 * CIR_W;
localparam FFT_IN_TOP = 22;

// butterfly pipeline, in cycles from read issue to write
localparam FFT_RAM_STAGES = 1;
localparam FFT_XBAR_STAGES = 1;
localparam FFT_MUL_STAGES = 5;
localparam FFT_ADD_STAGES = 2;
localparam FFT_WR_STAGES = 1;
localparam FFT_LAT = FFT_RAM_STAGES + FFT_XBAR_STAGES + FFT_MUL_STAGES + FFT_ADD_STAGES +
    FFT_WR_STAGES;

// Idle cycles before every pass after the first. A group reads points that
// the previous pass handled up to N/32 groups later, so short transforms wait
// for the pipeline to write them. The function only runs at elaboration, so
// it is kept out of the line and branch coverage.
// verilator coverage_off
function integer fft_pass_idle;
  input integer points;
  begin
    fft_pass_idle = (FFT_LAT + 1 > points / 32) ? FFT_LAT + 1 - points / 32 : 0;
  end
endfunction
// verilator coverage_on

// frame control states
localparam FFT_ST_W = 2;
localparam [FFT_ST_W-1:0] FFT_ST_IDLE = 2'd0;
localparam [FFT_ST_W-1:0] FFT_ST_WAIT = 2'd1;
localparam [FFT_ST_W-1:0] FFT_ST_FRAME = 2'd2;
localparam [FFT_ST_W-1:0] FFT_ST_SPECTRUM = 2'd3;
