// Register map, status codes and entry layout of sfu_aoa

localparam bit [31:0] AOA_ID_VALUE = 32'h5346_4101;

// registers
localparam bit [11:0] AOA_ID = 12'h000;
localparam bit [11:0] AOA_CONFIG_INFO = 12'h004;
localparam bit [11:0] AOA_CTRL = 12'h008;
localparam bit [11:0] AOA_SOFT_RESET = 12'h00C;
localparam bit [11:0] AOA_STATUS = 12'h010;
localparam bit [11:0] AOA_IRQ_STATUS = 12'h014;
localparam bit [11:0] AOA_IRQ_ENABLE = 12'h018;
localparam bit [11:0] AOA_FE_CFG = 12'h020;
localparam bit [11:0] AOA_ACQ_CFG0 = 12'h024;
localparam bit [11:0] AOA_ACQ_CFG1 = 12'h028;
localparam bit [11:0] AOA_ANGLE_CFG = 12'h02C;
localparam bit [11:0] AOA_SPAN = 12'h030;
localparam bit [11:0] AOA_OFFSET = 12'h034;
localparam bit [11:0] AOA_TAG = 12'h038;
localparam bit [11:0] AOA_CAL_CFG = 12'h040;
localparam bit [11:0] AOA_CAL_CTRL = 12'h044;
localparam bit [11:0] AOA_CAL_STATUS = 12'h048;
localparam bit [11:0] AOA_TIME_LOAD_LO = 12'h050;
localparam bit [11:0] AOA_TIME_LOAD_HI = 12'h054;
localparam bit [11:0] AOA_TIME_LOAD = 12'h058;
localparam bit [11:0] AOA_TIME_SNAP_LO = 12'h05C;
localparam bit [11:0] AOA_TIME_SNAP_HI = 12'h060;
localparam bit [11:0] AOA_FIFO_STATUS = 12'h0C0;
localparam bit [11:0] AOA_FIFO_DATA0 = 12'h0D0;
localparam bit [11:0] AOA_FIFO_DATA9 = 12'h0F4;
localparam bit [11:0] AOA_TABLE_BASE = 12'h100;
localparam bit [11:0] AOA_CODE_BASE = 12'h400;

// SOFT_RESET, CAL_CTRL and IRQ bits
localparam int AOA_SRST_RX = 0;
localparam int AOA_SRST_FIFO = 1;
localparam int AOA_CAL_START = 0;
localparam int AOA_CAL_ABORT = 1;
localparam int AOA_IRQ_PUSH = 0;
localparam int AOA_IRQ_ERROR = 1;
localparam int AOA_IRQ_DROP = 2;
localparam int AOA_IRQ_CAL = 3;

// STATUS fields
localparam int AOA_STATUS_STATE_LSB = 0;
localparam int AOA_STATUS_IN_FLIGHT = 3;
localparam int AOA_STATUS_GUARD = 4;
localparam int AOA_STATUS_CAL_LSB = 5;

// receive and calibration states
localparam int AOA_RX_IDLE = 0;
localparam int AOA_RX_SEARCH = 1;
localparam int AOA_RX_ESTIMATE = 2;
localparam int AOA_RX_SUMMING = 3;
localparam int AOA_RX_RESULT = 4;
localparam int AOA_CAL_IDLE = 0;
localparam int AOA_CAL_RUNNING = 1;
localparam int AOA_CAL_DONE = 2;
localparam int AOA_CAL_ABORTED = 3;

// result status
localparam bit [3:0] AOA_OK = 4'd0;
localparam bit [3:0] AOA_NO_PATH = 4'd1;
localparam bit [3:0] AOA_FIRST_TAP = 4'd2;
localparam bit [3:0] AOA_OUTSIDE_SPAN = 4'd3;
localparam bit [3:0] AOA_SATURATED = 4'd4;
localparam bit [3:0] AOA_LOST_LOCK = 4'd5;
localparam bit [3:0] AOA_MARKER_TIMEOUT = 4'd6;
localparam bit [3:0] AOA_SHORT_PREAMBLE = 4'd7;
localparam bit [3:0] AOA_ABORTED = 4'd8;

localparam int AOA_WORDS = 10;

function automatic string aoa_status_name(bit [3:0] status);
  case (status)
    AOA_OK: return "OK";
    AOA_NO_PATH: return "NO_PATH";
    AOA_FIRST_TAP: return "FIRST_TAP";
    AOA_OUTSIDE_SPAN: return "OUTSIDE_SPAN";
    AOA_SATURATED: return "SATURATED";
    AOA_LOST_LOCK: return "LOST_LOCK";
    AOA_MARKER_TIMEOUT: return "MARKER_TIMEOUT";
    AOA_SHORT_PREAMBLE: return "SHORT_PREAMBLE";
    AOA_ABORTED: return "ABORTED";
    default: return $sformatf("status%0d", status);
  endcase
endfunction
