// Register offsets and fields, byte addresses on the APB bus

localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

localparam SFU_ID_VALUE = 32'h5346_5501;

localparam REG_ID = 12'h000;
localparam REG_CONFIG_INFO = 12'h004;
localparam REG_CTRL = 12'h008;
localparam REG_SOFT_RESET = 12'h00C;
localparam REG_STATUS = 12'h010;
localparam REG_IRQ_STATUS = 12'h014;
localparam REG_IRQ_ENABLE = 12'h018;

localparam REG_FE_CFG = 12'h020;
localparam REG_ACQ_CFG0 = 12'h024;
localparam REG_ACQ_CFG1 = 12'h028;
localparam REG_ACQ_CFG2 = 12'h02C;
localparam REG_FPD_CFG = 12'h030;
localparam REG_ANT_DELAY = 12'h034;
localparam REG_TX_CFG = 12'h038;
localparam REG_RX_TAG = 12'h03C;
localparam REG_CODE_COMMIT = 12'h040;

localparam REG_TIME_LOAD_LO = 12'h050;
localparam REG_TIME_LOAD_HI = 12'h054;
localparam REG_TIME_LOAD = 12'h058;
localparam REG_TIME_SNAP_LO = 12'h05C;
localparam REG_TIME_SNAP_HI = 12'h060;

localparam REG_TX_TIME_LO = 12'h070;
localparam REG_TX_TIME_HI = 12'h074;
localparam REG_TX_REQ = 12'h078;

localparam REG_TRK_ALPHA = 12'h080;
localparam REG_TRK_BETA = 12'h084;
localparam REG_TRK_DT_LIMIT = 12'h088;
localparam REG_PRES_TIME_LO = 12'h08C;
localparam REG_PRES_TIME_HI = 12'h090;
localparam REG_PREDICT_REQ = 12'h094;

localparam REG_RNG_CMD = 12'h0A0;
localparam REG_RNG_RX1 = 12'h0A4;
localparam REG_RNG_TX2 = 12'h0A8;
localparam REG_RNG_RX3 = 12'h0AC;
localparam REG_RNG_HI = 12'h0B0;

localparam REG_FIFO_STATUS = 12'h0C0;
localparam REG_FIFO_DATA0 = 12'h0C4;
localparam REG_FIFO_DATA1 = 12'h0C8;
localparam REG_FIFO_DATA2 = 12'h0CC;
localparam REG_FIFO_DATA3 = 12'h0D0;

localparam REG_RX_INFO = 12'h0E0;
localparam REG_RX_CFO = 12'h0E4;

localparam REG_CODE_BASE = 12'h400;

// CTRL
localparam CTRL_RX_ENABLE_BIT = 0;
localparam CTRL_CIR_CAPTURE_BIT = 1;

// SOFT_RESET
localparam SRST_RX_BIT = 0;
localparam SRST_TX_ABORT_BIT = 1;
localparam SRST_FIFO_FLUSH_BIT = 2;
localparam SRST_TRK_CLEAR_LSB = 8;

// IRQ_STATUS and IRQ_ENABLE
localparam IRQ_RX_BIT = 0;
localparam IRQ_TX_BIT = 1;
localparam IRQ_TRK_BIT = 2;
localparam IRQ_ERROR_BIT = 3;
localparam IRQ_OVERFLOW_BIT = 4;
localparam IRQ_CIR_TRUNC_BIT = 5;
localparam IRQ_SPECTRUM_BIT = 6;
localparam IRQ_W = 7;
