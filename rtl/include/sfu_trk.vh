// Tracker sizes and operation kinds

// A command holds its slot for about 50 cycles, from the transfer to its
// issue into the loop, so eight slots cover the ten-cycle command spacing.
localparam TRK_SLOTS = 8;
localparam TRK_SLOT_W = 3;
localparam TRK_COUNT_W = 5;
localparam TRK_LIMIT_W = TIME_W + 2;
localparam TRK_GAIN_Q_W = RATE_FRAC_W;
localparam TRK_GAIN_NUM_W = TRK_GAIN_Q_W + TIME_W + 1;
localparam TRK_ERROR_W = 42;
localparam TRK_E_SUM_W = 74;
localparam TRK_R_SUM_W = 60;
localparam TRK_V_SUM_W = 84;
localparam TRK_P_SUM_W = 74;

// controller table index, one bit even for a single controller
localparam TRK_INDEX_W = (CTRL_COUNT > 4) ? 3 : (CTRL_COUNT > 2) ? 2 : 1;

// loop stages: state read into L1, write back from L9, result from L15
localparam TRK_LOOP_LAST = 9;
localparam TRK_STAGES = 14;

// The loop's products take their operands straight from wide registers, so
// they use 8-bit digits, as the ranging products do.
localparam TRK_PRODUCT_DIGIT_W = 8;

localparam TRK_KIND_W = 2;
localparam [TRK_KIND_W-1:0] TRK_KIND_UPDATE = 2'd0;
localparam [TRK_KIND_W-1:0] TRK_KIND_PREDICT = 2'd1;
localparam [TRK_KIND_W-1:0] TRK_KIND_REPORT = 2'd2;

// The tracker can take commands back to back after a stall, so divisions
// queue for the pool, which keeps up with one every TRK_DIV_SPACING cycles.
localparam TRK_DIV_SPACING = 10;
localparam TRK_DIV_LATENCY = 2 * (TRK_GAIN_Q_W / 2 + 1) + 4;
localparam TRK_DIVIDERS = (TRK_DIV_LATENCY + TRK_DIV_SPACING - 1) / TRK_DIV_SPACING;
