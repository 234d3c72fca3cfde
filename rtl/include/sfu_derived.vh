// Sizes derived from the FFT_N, CTRL_COUNT and ACC_WIDTH parameters

localparam LOG2N = (FFT_N >= 4096) ? 12 : (FFT_N >= 2048) ? 11 : (FFT_N >= 1024) ? 10 :
    (FFT_N >= 512) ? 9 : (FFT_N >= 256) ? 8 : (FFT_N >= 128) ? 7 : (FFT_N >= 64) ? 6 : 5;
localparam CHIPS = FFT_N / 4;
localparam CODE_W = 2 * CHIPS;
localparam BANK_DEPTH = FFT_N / 16;
localparam BANK_AW = LOG2N - 4;
localparam GROUP_W = LOG2N - 4;
localparam INDEX_W = LOG2N;
localparam POS_W = LOG2N + 6;
localparam ACC_WORD_W = 2 * ACC_WIDTH;
localparam CIR_WORD_W = 2 * CIR_W;
localparam FFT_TW_EXP_W = LOG2N - 1;
