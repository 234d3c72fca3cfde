// Outside-device models, called through DPI-C
package sfu_models_pkg;

  `include "sfu_models_dpi.svh"

  // shaper check results
  localparam int SHAPER_OK = 0;
  localparam int SHAPER_OFF_GRID = 1;
  localparam int SHAPER_ZERO_CHIP = 2;
  localparam int SHAPER_WRONG_SIGN = 3;
  localparam int SHAPER_MISSING = 4;
  localparam int SHAPER_DUPLICATE = 5;
  localparam int SHAPER_LANE_FINE = 6;
  localparam int SHAPER_BAD_ARGS = 7;

  // time base
  localparam longint UNITS_PER_SAMPLE = 64;
  localparam longint UNITS_PER_CYCLE = 128;
  localparam longint UNITS_PER_CHIP = 256;
  localparam longint TIME_MASK = (64'd1 << 40) - 1;

endpackage
