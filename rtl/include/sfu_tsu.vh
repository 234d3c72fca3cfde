// Timestamp and transmit scheduler constants

// minimum launch lead, a whole number of cycles
localparam TX_MIN_LEAD_CYCLES = 8;
localparam TX_MIN_LEAD = TX_MIN_LEAD_CYCLES * TIME_CYCLE_STEP;

// transmit states
localparam TX_STATE_W = 3;
localparam TX_IDLE = 3'd0;
localparam TX_CHECK = 3'd1;
localparam TX_PENDING = 3'd2;
localparam TX_ACTIVE = 3'd3;
localparam TX_PAYLOAD = 3'd4;

// acceptance pipeline depth after the request cycle
localparam TX_CHECK_CYCLES = 3;

// receive states
localparam RX_STATE_W = 2;
localparam RX_IDLE = 2'd0;
localparam RX_WAIT = 2'd1;

// split points of the wide adders
localparam CYCLE_LO_W = 17;
localparam CYCLE_HI_W = TIME_CYCLE_W - CYCLE_LO_W;
localparam TIME_LO_W = 20;
localparam TIME_HI_W = TIME_W - TIME_LO_W;

// chip generator
localparam CHIP_INDEX_W = LOG2N - 2;
localparam CHIP_GROUP = 16;
localparam CHIP_GROUP_W = 4;
localparam CHIP_GLOBAL_W = SYM_COUNT_W + CHIP_INDEX_W;
localparam FRAME_COUNT_W = SYM_COUNT_W + LOG2N - 1;
localparam TX_SYMBOLS_MAX = 1 << (SYM_COUNT_W - 1);

// mean slip divider
localparam SLIP_SCALED_W = SLIP_SUM_W + TIME_FRAC_W;
localparam DIV_COUNT_W = 5;

// result entry values, Kused in the low half of value32
localparam ENTRY_VALUE24_W = ENTRY_VALUE32_LSB - ENTRY_VALUE24_LSB;
localparam ENTRY_VALUE32_W = ENTRY_W - ENTRY_VALUE32_LSB;
localparam ENTRY_COUNT_W = ENTRY_VALUE32_W - DRIFT2_W;

// timestamp buffer entries
localparam TXBUF_W = TAG_W + TIME_W;
localparam RXBUF_W = TAG_W + TIME_W + DRIFT2_W;
