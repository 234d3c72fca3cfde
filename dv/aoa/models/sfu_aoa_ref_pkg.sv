// Angle-of-arrival reference model, called through DPI-C
package sfu_aoa_ref_pkg;

  `include "sfu_aoa_ref_dpi.svh"

  // result status
  localparam int AOA_REF_OK = 0;
  localparam int AOA_REF_NO_PATH = 1;
  localparam int AOA_REF_FIRST_TAP = 2;
  localparam int AOA_REF_OUTSIDE_SPAN = 3;
  localparam int AOA_REF_SATURATED = 4;
  localparam int AOA_REF_LOST_LOCK = 5;
  localparam int AOA_REF_MARKER_TIMEOUT = 6;
  localparam int AOA_REF_SHORT_PREAMBLE = 7;
  localparam int AOA_REF_ABORTED = 8;

  // fields of the entry
  localparam int AOA_REF_F_STATUS = 0;
  localparam int AOA_REF_F_TAG = 1;
  localparam int AOA_REF_F_SYMBOLS = 2;
  localparam int AOA_REF_F_ANGLE = 3;
  localparam int AOA_REF_F_CAL_PHASE = 4;
  localparam int AOA_REF_F_RAW_PHASE = 5;
  localparam int AOA_REF_F_TAP = 6;
  localparam int AOA_REF_F_PATH_TIME = 7;
  localparam int AOA_REF_F_COHERENCE = 8;
  localparam int AOA_REF_F_RATIO = 9;
  localparam int AOA_REF_F_ENERGY = 10;
  localparam int AOA_REF_F_FLOOR = 11;
  localparam int AOA_REF_F_SLIP_START = 12;
  localparam int AOA_REF_F_BASE_TIME = 13;
  localparam int AOA_REF_F_DRIFT = 14;
  localparam int AOA_REF_ENTRY_FIELDS = 15;

  // further values of the frame
  localparam int AOA_REF_F_MARKER_BASE = 15;
  localparam int AOA_REF_F_SATURATION = 16;
  localparam int AOA_REF_F_HAS_PATH = 17;
  localparam int AOA_REF_F_X = 18;
  localparam int AOA_REF_F_Y = 19;
  localparam int AOA_REF_F_SIGMA = 20;
  localparam int AOA_REF_F_P_RE = 21;
  localparam int AOA_REF_F_P_IM = 22;
  localparam int AOA_REF_F_E_A = 23;
  localparam int AOA_REF_F_E_B = 24;
  localparam int AOA_REF_F_THRESHOLD = 25;
  localparam int AOA_REF_F_PEAK = 26;
  localparam int AOA_REF_F_PSI_CLAMPED = 27;
  localparam int AOA_REF_FIELDS = 28;

  // sums
  localparam int AOA_REF_SUM_P_RE = 0;
  localparam int AOA_REF_SUM_P_IM = 1;
  localparam int AOA_REF_SUM_E_A = 2;
  localparam int AOA_REF_SUM_E_B = 3;
  localparam int AOA_REF_SUM_N_A = 4;
  localparam int AOA_REF_SUM_N_B = 5;

  // frame return codes
  localparam int AOA_REF_DONE = 0;
  localparam int AOA_REF_BAD_ARGS = 1;
  localparam int AOA_REF_NO_SAMPLES = 2;

endpackage
